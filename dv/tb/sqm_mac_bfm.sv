// MAC scheduler: transmit stream sink paced by wire bytes

// Testbench processes update their own state with blocking assignments and
// hand port values to int-based tasks, so these warnings are waived here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// State starts at a known value, BFM outputs are driven by the clocked process
// and by the directed tasks, and task results are used only in part.
/* verilator lint_off PROCASSINIT */
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */

module sqm_mac_bfm (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_tx_valid,
    input  logic [13:0] i_tx_length,
    output logic        o_tx_ready
);

  // One cycle is 100000 budget units, and a byte on the wire at 100 Gb/s
  // costs 3072 of them at 384 MHz (8 / 100 ns times 0.384 cycles per ns).
  localparam int CYCLE_UNITS = 100000;
  localparam int BYTE_UNITS = 3072;
  localparam int OVERHEAD_BYTES = 20;

  // Pacing and stall controls set by the test
  bit paced = 1;
  int unsigned stall_permille = 0;
  int unsigned max_stall = 1;
  bit hold = 0;

  int budget = CYCLE_UNITS;
  int unsigned stall_left = 0;

  initial o_tx_ready = 0;

  // Spend the wire time of each transfer
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      budget = CYCLE_UNITS;
    end else begin
      if (i_tx_valid && o_tx_ready) budget -= (int'(i_tx_length) + OVERHEAD_BYTES) * BYTE_UNITS;
      budget += CYCLE_UNITS;
      if (budget > CYCLE_UNITS) budget = CYCLE_UNITS;
    end
    if (stall_left != 0) stall_left--;
    else if (stall_permille != 0 && ($urandom % 1000) < stall_permille)
      stall_left = 1 + $urandom % max_stall;
    o_tx_ready <= !hold && stall_left == 0 && (!paced || budget > 0);
  end

endmodule

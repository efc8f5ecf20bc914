// Buffer manager: discard stream sink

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

module sqm_bufmgr_bfm (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_disc_valid,
    output logic o_disc_ready
);

  // Backpressure controls set by the test
  int unsigned busy_permille = 0;
  int unsigned max_stall = 1;
  bit hold = 0;

  int unsigned stall_left = 0;

  initial o_disc_ready = 0;

  // Draw backpressure
  always @(posedge i_clk) begin
    if (stall_left != 0) stall_left--;
    else if (busy_permille != 0 && ($urandom % 1000) < busy_permille)
      stall_left = 1 + $urandom % max_stall;
    o_disc_ready <= !hold && stall_left == 0;
  end

endmodule

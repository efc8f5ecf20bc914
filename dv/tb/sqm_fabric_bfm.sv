// Switch fabric: enqueue stream source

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

module sqm_fabric_bfm
  import sqm_tb_pkg::*;
#(
    parameter int unsigned NUM_FLOWS = 16384
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic        o_enq_valid,
    input  logic        i_enq_ready,
    output logic [13:0] o_enq_flow,
    output logic [13:0] o_enq_length,
    output logic [19:0] o_enq_handle
);

  localparam int CYCLE_UNITS = 100000;
  localparam int BYTE_UNITS = 3072;
  localparam int OVERHEAD_BYTES = 20;

  localparam int unsigned LENGTH_MIXED = 0;
  localparam int unsigned LENGTH_FIXED = 1;
  localparam int unsigned LENGTH_UNIFORM = 2;

  // Traffic controls set by the test
  int unsigned flows[$];
  int unsigned shares[$];
  int unsigned disabled_flows[$];
  int unsigned load_percent = 100;
  int unsigned length_mode = LENGTH_MIXED;
  int unsigned fixed_length = 64;
  int unsigned min_length = 64;
  int unsigned max_length = 9216;
  int unsigned burst_mean = 4;
  int unsigned invalid_percent = 0;
  int unsigned packet_limit = 0;
  bit running = 0;

  // Progress
  int unsigned sent = 0;
  int unsigned sent_invalid = 0;
  bit pending = 0;

  longint budget = CYCLE_UNITS;
  int unsigned burst_index = 0;
  int unsigned burst_left = 0;

  initial begin
    o_enq_valid  = 0;
    o_enq_flow   = 0;
    o_enq_length = 0;
    o_enq_handle = 0;
  end

  function automatic int unsigned total_share();
    int unsigned total;
    total = 0;
    foreach (shares[i]) total += shares[i];
    return total;
  endfunction

  // Pick the flow of the next descriptor; a burst ends when its share drops to zero
  function automatic int unsigned pick_flow();
    int unsigned draw;
    if (burst_left != 0 && shares[burst_index] == 0) burst_left = 0;
    if (burst_left == 0) begin
      draw = $urandom % total_share();
      foreach (shares[i]) begin
        if (draw < shares[i]) begin
          burst_index = i;
          break;
        end
        draw -= shares[i];
      end
      burst_left = 1 + $urandom % (2 * burst_mean);
    end
    burst_left--;
    return flows[burst_index];
  endfunction

  function automatic int unsigned pick_length();
    int unsigned draw;
    case (length_mode)
      LENGTH_FIXED:   return fixed_length;
      LENGTH_UNIFORM: return min_length + $urandom % (max_length - min_length + 1);
      default: begin
        draw = $urandom % 10;
        if (draw < 4) return 64 + $urandom % 193;
        if (draw < 8) return 257 + $urandom % 1262;
        return 1519 + $urandom % 7698;
      end
    endcase
  endfunction

  // Build the next descriptor, invalid on request
  task automatic next_descriptor(output int unsigned flow, output int unsigned length);
    int unsigned reason;
    flow   = pick_flow();
    length = pick_length();
    if (invalid_percent == 0 || ($urandom % 100) >= invalid_percent) return;
    sent_invalid++;
    reason = $urandom % 3;
    if (reason == 0 && NUM_FLOWS < 16384) begin
      flow = NUM_FLOWS + $urandom % (16384 - NUM_FLOWS);
    end else if (reason <= 1 && disabled_flows.size() != 0) begin
      flow = disabled_flows[$urandom%disabled_flows.size()];
      if ($urandom % 4 == 0) length = $urandom % 64;
    end else begin
      length = ($urandom % 2 == 0) ? $urandom % 64 : 9217 + $urandom % (16384 - 9217);
    end
  endtask

  // Present descriptors at the offered load
  always @(posedge i_clk) begin
    int unsigned flow;
    int unsigned length;
    if (!i_rst_n) begin
      o_enq_valid <= 0;
      pending = 0;
      budget = CYCLE_UNITS;
      burst_left = 0;
    end else begin
      if (pending && o_enq_valid && i_enq_ready) begin
        pending = 0;
        sent++;
        budget -= (longint'(o_enq_length) + OVERHEAD_BYTES) * BYTE_UNITS * 100 / longint'(load_percent);
        o_enq_valid <= 0;
      end
      budget += CYCLE_UNITS;
      if (budget > CYCLE_UNITS) budget = CYCLE_UNITS;
      if (!pending && running && budget > 0 && flows.size() != 0 && total_share() != 0 &&
          (packet_limit == 0 || sent < packet_limit)) begin
        next_descriptor(flow, length);
        pending = 1;
        o_enq_valid  <= 1;
        o_enq_flow   <= 14'(flow);
        o_enq_length <= 14'(length);
        o_enq_handle <= 20'(pool.issue());
      end
    end
  end

  // Send one descriptor now and wait for its transfer
  task automatic send(input int unsigned flow, input int unsigned length,
                      input int unsigned handle);
    while (pending) @(posedge i_clk);
    @(posedge i_clk);
    if (!pool.claim(handle))
      tb_fail($sformatf("directed handle 0x%05h is already in flight", handle));
    pending = 1;
    o_enq_valid  <= 1;
    o_enq_flow   <= 14'(flow);
    o_enq_length <= 14'(length);
    o_enq_handle <= 20'(handle);
    while (pending && i_rst_n) @(posedge i_clk);
  endtask

  task automatic send_any(input int unsigned flow, input int unsigned length);
    while (pending) @(posedge i_clk);
    send(flow, length, pool.next_free());
  endtask

  // Stop new descriptors and wait until the last one is taken
  task automatic quiesce();
    running = 0;
    while (pending && i_rst_n) @(posedge i_clk);
  endtask

endmodule

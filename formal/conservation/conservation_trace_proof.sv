// Fixed-trace conservation harness

module conservation_trace_proof
  import sqm_pkg::*;
#(
    parameter int unsigned        FIRST_CYCLE = 125,
    parameter int unsigned        TRANSFERS   = 0,
    parameter logic        [31:0] FLOWS       = '0,
    parameter logic        [31:0] JUMBOS      = '0,
    parameter int unsigned        STEPS       = 0,
    parameter logic        [63:0] TX_READY    = '0,
    parameter logic        [63:0] DISC_READY  = '0
) (
    input logic    clk,
    input logic    enq_flow_odd,
    input length_t enq_length,
    input handle_t enq_handle,
    input logic    tx_ready,
    input logic    disc_ready,
    input handle_t watch_older,
    input handle_t watch_younger
);

  localparam handle_t UNUSED_OLDER = '1 - 1'b1;
  localparam handle_t UNUSED_YOUNGER = '1;

  // Narrowed harness with its own parameters
  conservation_narrow_proof u_narrow (
      .clk          (clk),
      .enq_flow_odd (enq_flow_odd),
      .enq_length   (enq_length),
      .enq_handle   (enq_handle),
      .tx_ready     (tx_ready),
      .disc_ready   (disc_ready),
      .watch_older  (watch_older),
      .watch_younger(watch_younger)
  );

  // Count cycles from the first state of the simulated prefix
  // The initial value is the first state, as in the narrowed harness.
  logic [ 7:0] cycle_r = 8'd0;
  logic [ 7:0] step;
  logic [15:0] accepted;

  always_ff @(posedge clk) begin
    if (cycle_r != 8'hFF) begin
      cycle_r <= cycle_r + 1'b1;
    end
  end

  assign step = cycle_r - 8'(FIRST_CYCLE);
  assign accepted = u_narrow.u_proof.accepted_r;

  // Follow the fixed trace
  // Transfer i takes bit i of FLOWS and JUMBOS and the handle i, and step k
  // takes bit k of each ready pattern. Later transfers and steps stay free.
  always_comb begin
    if (cycle_r >= 8'(FIRST_CYCLE)) begin
      assume (watch_older == UNUSED_OLDER);
      assume (watch_younger == UNUSED_YOUNGER);
      if (accepted < 16'(TRANSFERS)) begin
        assume (enq_flow_odd == FLOWS[accepted[4:0]]);
        assume (enq_length == (JUMBOS[accepted[4:0]] ? length_t'(MAX_LENGTH) :
            length_t'(MIN_LENGTH)));
        assume (enq_handle == handle_t'(accepted));
      end
      if (step < 8'(STEPS)) begin
        assume (tx_ready == TX_READY[step[5:0]]);
        assume (disc_ready == DISC_READY[step[5:0]]);
      end
    end
  end

endmodule

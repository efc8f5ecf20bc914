// Loss-weight divider equivalence miter

module sqm_loss_calib_divider_miter
  import sqm_pkg::*;
#(
    parameter int unsigned SUM_W = METER_W + 2
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_start,
    input logic [RATIO_W-1:0] i_ratio,
    input logic [  SUM_W-1:0] i_sum_low,
    input logic [  SUM_W-1:0] i_sum_high
);

  logic            gold_busy;
  logic [LW_W-1:0] gold_quotient;
  logic            gate_busy;
  logic [LW_W-1:0] gate_quotient;
  logic            first_r = 1'b1;

  // State encoding and step count width of the divider
  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_MULTIPLY = 2'd1;
  localparam logic [1:0] STATE_DIVIDE = 2'd3;
  localparam int unsigned STEP_W = $clog2(LW_W - 1);

  sqm_loss_calib_divider #(
      .SUM_W(SUM_W)
  ) u_gold (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_start),
      .i_ratio(i_ratio),
      .i_sum_low(i_sum_low),
      .i_sum_high(i_sum_high),
      .o_busy(gold_busy),
      .o_quotient(gold_quotient)
  );

  sqm_loss_calib_divider_gate #(
      .SUM_W(SUM_W)
  ) u_gate (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_start),
      .i_ratio(i_ratio),
      .i_sum_low(i_sum_low),
      .i_sum_high(i_sum_high),
      .o_busy(gate_busy),
      .o_quotient(gate_quotient)
  );

  always_ff @(posedge i_clk) first_r <= 1'b0;

  // Start both copies from one reset, with every other register free
  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // Check equal outputs after the reset
  always_comb begin
    if (!first_r) assert (gold_busy == gate_busy && gold_quotient == gate_quotient);
  end

  // Check equal state, except ratio bits that the multiply has shifted past
  // The divider leaves its datapath registers out of reset, so they are only
  // compared in the states that have loaded them.
  always_comb begin
    if (!first_r) begin
      assert (u_gold.state_r == u_gate.state_r);
      assert (u_gold.quotient_r == u_gate.quotient_r);
      if (u_gold.state_r != STATE_IDLE) begin
        assert (u_gold.step_r == u_gate.step_r);
        assert (u_gold.low_r == u_gate.low_r);
        assert (u_gold.high_r == u_gate.high_r);
        assert (u_gold.product_r == u_gate.product_r);
      end
      if (u_gold.state_r == STATE_MULTIPLY) begin
        assert (u_gold.step_r <= STEP_W'(RATIO_W - 1));
        assert (((u_gold.ratio_r ^ u_gate.ratio_r) >> (STEP_W'(RATIO_W - 1) - u_gold.step_r)) == '0);
      end
      if (u_gold.state_r == STATE_DIVIDE) begin
        assert (u_gold.remainder_r == u_gate.remainder_r);
        assert (u_gold.bits_r == u_gate.bits_r);
      end
    end
  end

endmodule

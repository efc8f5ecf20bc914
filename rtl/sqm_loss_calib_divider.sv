// Loss-weight divider

module sqm_loss_calib_divider
  import sqm_pkg::*;
#(
    parameter int unsigned SUM_W = METER_W + 2
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_start,
    input  logic [RATIO_W-1:0] i_ratio,
    input  logic [  SUM_W-1:0] i_sum_low,
    input  logic [  SUM_W-1:0] i_sum_high,
    output logic               o_busy,
    output logic [   LW_W-1:0] o_quotient
);

  // The numerator is ratio * low * 256. The quotient saturates at LW_MAX, so
  // only its low QUOT_W bits are developed, after a check of the upper part.
  localparam int unsigned QUOT_W = LW_W - 1;
  localparam int unsigned FRAC_SHIFT = 8;
  localparam int unsigned ACC_W = RATIO_W + SUM_W;
  localparam int unsigned TAIL_W = QUOT_W - FRAC_SHIFT;
  localparam int unsigned HEAD_W = ACC_W - TAIL_W;
  localparam int unsigned REM_W = SUM_W + 1;
  localparam int unsigned STEP_W = $clog2(QUOT_W);

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_MULTIPLY,
    STATE_CHECK,
    STATE_DIVIDE
  } state_e;

  state_e               state_r;
  state_e               state_nxt;
  logic   [ STEP_W-1:0] step_r;
  logic   [ STEP_W-1:0] step_nxt;
  logic   [RATIO_W-1:0] ratio_r;
  logic   [RATIO_W-1:0] ratio_nxt;
  logic   [  SUM_W-1:0] low_r;
  logic   [  SUM_W-1:0] low_nxt;
  logic   [  SUM_W-1:0] high_r;
  logic   [  SUM_W-1:0] high_nxt;
  logic   [  ACC_W-1:0] product_r;
  logic   [  ACC_W-1:0] product_nxt;
  logic   [  REM_W-1:0] remainder_r;
  logic   [  REM_W-1:0] remainder_nxt;
  logic   [ QUOT_W-1:0] bits_r;
  logic   [ QUOT_W-1:0] bits_nxt;
  logic   [   LW_W-1:0] quotient_r;
  logic   [   LW_W-1:0] quotient_nxt;
  logic   [  REM_W-1:0] trial;
  logic   [ HEAD_W-1:0] head;

  assign head  = product_r[ACC_W-1:TAIL_W];
  assign trial = {remainder_r[REM_W-2:0], bits_r[QUOT_W-1]};

  always_comb begin
    state_nxt     = state_r;
    step_nxt      = step_r;
    ratio_nxt     = ratio_r;
    low_nxt       = low_r;
    high_nxt      = high_r;
    product_nxt   = product_r;
    remainder_nxt = remainder_r;
    bits_nxt      = bits_r;
    quotient_nxt  = quotient_r;

    case (state_r)
      STATE_IDLE: begin
        if (i_start) begin
          ratio_nxt   = i_ratio;
          low_nxt     = i_sum_low;
          high_nxt    = i_sum_high;
          product_nxt = '0;
          step_nxt    = STEP_W'(RATIO_W - 1);
          state_nxt   = STATE_MULTIPLY;
        end
      end

      // Multiply ratio by low, one ratio bit per cycle from the top
      STATE_MULTIPLY: begin
        product_nxt = {product_r[ACC_W-2:0], 1'b0};
        if (ratio_r[RATIO_W-1]) begin
          product_nxt = product_nxt + ACC_W'(low_r);
        end
        ratio_nxt = {ratio_r[RATIO_W-2:0], 1'b0};
        step_nxt  = step_r - 1'b1;
        if (step_r == '0) begin
          state_nxt = STATE_CHECK;
        end
      end

      // Saturate when high is zero or the quotient needs bit 31
      STATE_CHECK: begin
        if (high_r == '0 || REM_W'(head) >= REM_W'(high_r)) begin
          quotient_nxt = LW_MAX;
          state_nxt    = STATE_IDLE;
        end else begin
          remainder_nxt = REM_W'(head);
          bits_nxt      = {product_r[TAIL_W-1:0], FRAC_SHIFT'(0)};
          quotient_nxt  = '0;
          step_nxt      = STEP_W'(QUOT_W - 1);
          state_nxt     = STATE_DIVIDE;
        end
      end

      // Develop one quotient bit per cycle
      STATE_DIVIDE: begin
        if (trial >= REM_W'(high_r)) begin
          remainder_nxt = trial - REM_W'(high_r);
          quotient_nxt  = {quotient_r[LW_W-2:0], 1'b1};
        end else begin
          remainder_nxt = trial;
          quotient_nxt  = {quotient_r[LW_W-2:0], 1'b0};
        end
        bits_nxt = {bits_r[QUOT_W-2:0], 1'b0};
        step_nxt = step_r - 1'b1;
        if (step_r == '0) begin
          state_nxt = STATE_IDLE;
        end
      end

      default: state_nxt = STATE_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= STATE_IDLE;
      quotient_r <= LW_ONE;
    end else begin
      state_r    <= state_nxt;
      quotient_r <= quotient_nxt;
    end
  end

  // Datapath registers need no reset
  always_ff @(posedge i_clk) begin
    step_r      <= step_nxt;
    ratio_r     <= ratio_nxt;
    low_r       <= low_nxt;
    high_r      <= high_nxt;
    product_r   <= product_nxt;
    remainder_r <= remainder_nxt;
    bits_r      <= bits_nxt;
  end

  assign o_busy     = (state_r != STATE_IDLE);
  assign o_quotient = quotient_r;

`ifndef SYNTHESIS

  // Check start only when idle
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy;
  endproperty
  a_start_idle :
  assert property (p_start_idle);

  // Check remainder below divisor
  property p_remainder_bound;
    @(posedge i_clk) disable iff (!i_rst_n)
    (state_r == STATE_DIVIDE) |-> (remainder_r < REM_W'(high_r));
  endproperty
  a_remainder_bound :
  assert property (p_remainder_bound);

`endif

endmodule

// Discard counter and loss weight

module sqm_loss_calib_counter
  import sqm_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_phase_a,
    input  logic             i_phase_b,
    input  logic             i_load_slot,
    input  logic [ LW_W-1:0] i_quotient,
    input  logic             i_discard_run,
    input  logic             i_discard_high,
    input  logic             i_fallback,
    output logic             o_want_low,
    output logic [CNT_W-1:0] o_cnt,
    output logic [ LW_W-1:0] o_lw,
    output logic [CNT_W-1:0] o_cnt_nxt
);

  localparam int unsigned WIDE_W = CNT_W + 2;

  typedef logic signed [WIDE_W-1:0] wide_t;

  localparam wide_t ONE = wide_t'(LW_ONE);
  localparam wide_t TWO = ONE <<< 1;
  localparam wide_t HALF = ONE >>> 1;

  // Counter updates a slot can make
  typedef enum logic [2:0] {
    UPDATE_KEEP,
    UPDATE_LOW,
    UPDATE_HIGH,
    UPDATE_LOW_FALLBACK,
    UPDATE_HIGH_FALLBACK
  } update_e;

  localparam int unsigned UPDATES = 5;

  // Counter value after an update, and whether the next slot wants low
  typedef struct packed {
    wide_t value;
    logic  want_low;
  } outcome_t;

  logic     [CNT_W-1:0] cnt_r;
  logic                 want_low_r;
  logic     [ LW_W-1:0] lw_r;
  wide_t                lw_neg_r;
  wide_t                lw_less_two_r;
  wide_t                lw_twice_less_one_r;
  logic                 lw_half_r;

  wide_t                q_neg_r;
  wide_t                q_less_one_r;
  wide_t                q_less_two_r;
  wide_t                q_neg_less_one_r;
  wide_t                q_twice_less_one_r;
  wide_t                q_plus_lw_r;
  wide_t                lw_less_q_r;
  wide_t                q_plus_lw_less_one_r;
  logic                 q_half_r;
  logic                 lw_above_q_r;
  logic                 lw_fits_q_r;
  logic                 lw_neg_fits_q_r;

  wide_t                cnt;
  wide_t                lw;
  wide_t                q;
  logic                 negative;
  outcome_t             step                 [UPDATES];
  outcome_t             loaded               [UPDATES];
  outcome_t             outcome_r            [UPDATES];
  update_e              update;
  update_e              update_r;

  assign cnt      = wide_t'(signed'(cnt_r));
  assign lw       = wide_t'(lw_r);
  assign q        = wide_t'(i_quotient);
  assign negative = cnt_r[CNT_W-1];

  // Clamp an outcome to plus or minus the weight being loaded
  function automatic outcome_t load_clamp(input outcome_t unclamped, input logic above,
                                          input logic below, input wide_t limit,
                                          input wide_t limit_neg, input logic limit_half);
    outcome_t result;
    result = unclamped;
    if (above) begin
      result.value    = limit;
      result.want_low = 1'b0;
    end else if (below) begin
      result.value    = limit_neg;
      result.want_low = limit_half;
    end
    return result;
  endfunction

  // Prepare the bounds of the weight being loaded.
  // The quotient settles well before the load slot, so two steps suffice.
  always_ff @(posedge i_clk) begin
    q_neg_r              <= -q;
    q_less_one_r         <= q - ONE;
    q_less_two_r         <= q - TWO;
    // -Q - 1.0 is ~Q - (1.0 - 1), one subtraction
    q_neg_less_one_r     <= ~q - (ONE - wide_t'(1));
    q_twice_less_one_r   <= (q <<< 1) - ONE;
    q_plus_lw_r          <= q + lw;
    lw_less_q_r          <= lw - q;
    q_half_r             <= (q >= HALF);
    lw_above_q_r         <= (lw > q);
    q_plus_lw_less_one_r <= q_plus_lw_r - ONE;
    lw_fits_q_r          <= (lw <= q_less_one_r);
    lw_neg_fits_q_r      <= (lw_neg_r <= q_less_one_r);
  end

  // Compute every update from the current counter.
  // A low fallback runs only when CNT + 1.0 is above LW, so its clamp always
  // gives LW. A high fallback runs only when CNT + 1.0 is at most LW, so only
  // its lower clamp can apply.
  always_comb begin
    step[UPDATE_KEEP] = outcome_t'{value: cnt, want_low: want_low_r};
    step[UPDATE_LOW] = outcome_t'{value: cnt + ONE, want_low: (cnt <= lw_less_two_r)};
    step[UPDATE_HIGH] = outcome_t'{value: cnt - lw, want_low: (cnt <= lw_twice_less_one_r)};
    step[UPDATE_LOW_FALLBACK] = outcome_t'{value: lw, want_low: 1'b0};
    step[UPDATE_HIGH_FALLBACK] = negative ? outcome_t
'{value: lw_neg_r, want_low: lw_half_r}
    : step[UPDATE_HIGH];
  end

  // Clamp each update to the new weight in the load slot
  always_comb begin
    loaded[UPDATE_KEEP] = load_clamp(
      outcome_t
'{value: cnt, want_low: (cnt <= q_less_one_r)},
      cnt > q,
      cnt < q_neg_r,
      q,
      q_neg_r,
      q_half_r
    );
    loaded[UPDATE_LOW] = load_clamp(
      outcome_t
'{value: cnt + ONE, want_low: (cnt <= q_less_two_r)},
      !(cnt <= q_less_one_r),
      cnt < q_neg_less_one_r,
      q,
      q_neg_r,
      q_half_r
    );
    loaded[UPDATE_HIGH] = load_clamp(
      outcome_t
'{value: cnt - lw, want_low: (cnt <= q_plus_lw_less_one_r)},
      cnt > q_plus_lw_r,
      cnt < lw_less_q_r,
      q,
      q_neg_r,
      q_half_r
    );
    loaded[UPDATE_LOW_FALLBACK] = load_clamp(outcome_t'{value: lw, want_low: lw_fits_q_r},
                                             lw_above_q_r, 1'b0, q, q_neg_r, q_half_r);
    loaded[UPDATE_HIGH_FALLBACK] = negative ? load_clamp(
      outcome_t
'{value: lw_neg_r, want_low: lw_neg_fits_q_r},
      1'b0,
      lw_above_q_r,
      q,
      q_neg_r,
      q_half_r
    ) : loaded[UPDATE_HIGH];
  end

  // Decide which update the slot makes
  always_comb begin
    update = UPDATE_KEEP;
    if (i_discard_run) begin
      if (i_discard_high) begin
        update = i_fallback ? UPDATE_HIGH_FALLBACK : UPDATE_HIGH;
      end else begin
        update = i_fallback ? UPDATE_LOW_FALLBACK : UPDATE_LOW;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_r <= UPDATE_KEEP;
    end else if (i_phase_a) begin
      update_r <= update;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_phase_a) begin
      outcome_r <= i_load_slot ? loaded : step;
    end
  end

  // Apply the update and load the weight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r               <= '0;
      want_low_r          <= 1'b1;
      lw_r                <= LW_ONE;
      lw_neg_r            <= -ONE;
      lw_less_two_r       <= -ONE;
      lw_twice_less_one_r <= ONE;
      lw_half_r           <= 1'b1;
    end else if (i_phase_b) begin
      cnt_r      <= CNT_W'(outcome_r[update_r].value);
      want_low_r <= outcome_r[update_r].want_low;
      if (i_load_slot) begin
        lw_r                <= i_quotient;
        lw_neg_r            <= q_neg_r;
        lw_less_two_r       <= q_less_two_r;
        lw_twice_less_one_r <= q_twice_less_one_r;
        lw_half_r           <= q_half_r;
      end
    end
  end

  assign o_want_low = want_low_r;
  assign o_cnt      = cnt_r;
  assign o_lw       = lw_r;

  // Give CNT of the next cycle to the register reads
  always_comb begin
    o_cnt_nxt = cnt_r;
    if (!i_rst_n) begin
      o_cnt_nxt = '0;
    end else if (i_phase_b) begin
      o_cnt_nxt = CNT_W'(outcome_r[update_r].value);
    end
  end

`ifndef SYNTHESIS

  // Check the registered choice matches the counter
  property p_want_low;
    @(posedge i_clk) disable iff (!i_rst_n) want_low_r == (cnt + ONE <= lw);
  endproperty
  a_want_low :
  assert property (p_want_low);

  // Check the bounds kept with the weight
  property p_weight_bounds;
    @(posedge i_clk) disable iff (!i_rst_n)
    (lw_neg_r == -lw) && (lw_less_two_r == lw - TWO) && (lw_twice_less_one_r == (lw <<< 1) - ONE) &&
      (lw_half_r == (lw >= HALF));
  endproperty
  a_weight_bounds :
  assert property (p_weight_bounds);

  // Check the quotient is settled for the load slot
  property p_quotient_settled;
    @(posedge i_clk) disable iff (!i_rst_n) (i_phase_a && i_load_slot) |-> ($stable(
        i_quotient
    ) && $past(
        $stable(i_quotient)
    ));
  endproperty
  a_quotient_settled :
  assert property (p_quotient_settled);

  // Check a low fallback only follows a wanted high discard, and a high one a wanted low
  property p_fallback_side;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_phase_a && i_discard_run && i_fallback) |-> (i_discard_high == want_low_r);
  endproperty
  a_fallback_side :
  assert property (p_fallback_side);

  // Check the counter stays unclamped -max(LW, 1.0) to LW
  property p_cnt_bound;
    @(posedge i_clk) disable iff (!i_rst_n) (cnt <= lw) && (cnt >= -lw || cnt >= -ONE);
  endproperty
  a_cnt_bound :
  assert property (p_cnt_bound);

`endif

endmodule

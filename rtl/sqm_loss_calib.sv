// Loss calibration

module sqm_loss_calib
  import sqm_pkg::*;
#(
    parameter  int unsigned NUM_DELAY_CLASSES = 4,
    localparam int unsigned NUM_CLASSES       = 2 * NUM_DELAY_CLASSES
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_init_done,
    input  logic                        i_slot_phase,
    input  logic      [    RATIO_W-1:0] i_target_ratio,
    input  logic                        i_admit,
    input  class_id_t                   i_admit_class,
    input  logic      [NUM_CLASSES-1:0] i_eligible,
    input  logic                        i_discard_run,
    input  logic                        i_discard_threshold,
    output logic                        o_want_low,
    output logic                        o_discard_high,
    output class_id_t                   o_victim_class,
    output logic      [      CNT_W-1:0] o_cnt,
    output logic      [       LW_W-1:0] o_lw,
    output logic      [    METER_W-1:0] o_meter            [NUM_CLASSES],
    output logic      [  DEFICIT_W-1:0] o_deficit          [NUM_CLASSES]
);

  localparam int unsigned SLOT_W = $clog2(INTERVAL_SLOTS);
  localparam int unsigned COUNT_W = SLOT_W + 1;
  localparam int unsigned COUNT_SHIFT = 6;
  localparam int unsigned SUM_W = METER_W + 2;
  localparam int unsigned WIDE_W = DEFICIT_W + 2;
  localparam int unsigned CNT_WIDE_W = CNT_W + 2;
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(INTERVAL_SLOTS - 1);
  localparam logic [SLOT_W-1:0] LOAD_SLOT = SLOT_W'(LW_LOAD_DELAY - 1);

  // Even classes are low loss priority
  function automatic logic [NUM_CLASSES-1:0] priority_mask(input logic high);
    logic [NUM_CLASSES-1:0] mask;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      mask[c] = (c % 2 == 1) == high;
    end
    return mask;
  endfunction

  localparam logic [NUM_CLASSES-1:0] LOW_MASK = priority_mask(1'b0);
  localparam logic [NUM_CLASSES-1:0] HIGH_MASK = priority_mask(1'b1);

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [CNT_WIDE_W-1:0] cnt_wide_t;

  localparam cnt_wide_t ONE_WIDE = cnt_wide_t'(LW_ONE);

  logic                        phase_a;
  logic                        phase_b;

  logic      [     SLOT_W-1:0] slot_r;
  logic                        interval_seen_r;
  logic                        interval_end;
  logic                        lw_load;
  logic                        divider_start;

  logic      [    COUNT_W-1:0] admit_count_r   [NUM_CLASSES];
  logic      [    METER_W-1:0] meter_r         [NUM_CLASSES];
  logic      [      SUM_W-1:0] sum_low;
  logic      [      SUM_W-1:0] sum_high;
  logic      [      SUM_W-1:0] sum_low_r;
  logic      [      SUM_W-1:0] sum_high_r;

  logic                        divider_busy;
  logic      [       LW_W-1:0] quotient;

  logic      [      CNT_W-1:0] cnt_r;
  logic      [      CNT_W-1:0] cnt_nxt;
  logic      [       LW_W-1:0] lw_r;
  cnt_wide_t                   cnt_wide;
  cnt_wide_t                   lw_wide;
  cnt_wide_t                   cnt_low;
  cnt_wide_t                   cnt_high;
  cnt_wide_t                   cnt_step;
  // The clamped values fit CNT_W, so their guard bits go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  cnt_wide_t                   cnt_clamped;
  cnt_wide_t                   quotient_wide;
  cnt_wide_t                   cnt_load;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                        eligible_low;
  logic                        eligible_high;
  logic                        wanted_high;
  logic                        fallback;
  logic                        discard_high;

  logic      [  DEFICIT_W-1:0] deficit_r       [NUM_CLASSES];
  wide_t                       raised          [NUM_CLASSES];
  wide_t                       raised_r        [NUM_CLASSES];
  logic      [NUM_CLASSES-1:0] beats           [NUM_CLASSES];
  logic      [NUM_CLASSES-1:0] candidates;
  logic      [NUM_CLASSES-1:0] winners;
  class_id_t                   victim;

  logic                        update_r;
  logic                        update_high_r;
  class_id_t                   victim_r;
  wide_t                       update_sum;

  assign phase_a       = i_init_done && !i_slot_phase;
  assign phase_b       = i_init_done && i_slot_phase;

  // Track the slot within the interval
  assign interval_end  = phase_b && (slot_r == LAST_SLOT);
  assign lw_load       = phase_b && interval_seen_r && (slot_r == LOAD_SLOT);
  assign divider_start = phase_a && interval_seen_r && (slot_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r          <= '0;
      interval_seen_r <= 1'b0;
    end else if (phase_b) begin
      slot_r <= slot_r + 1'b1;
      if (slot_r == LAST_SLOT) begin
        interval_seen_r <= 1'b1;
      end
    end
  end

  // Count admissions and age the meters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        admit_count_r[c] <= '0;
        meter_r[c]       <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (interval_end) begin
          admit_count_r[c] <= '0;
          meter_r[c] <= meter_r[c] - (meter_r[c] >> 2) + (METER_W'(admit_count_r[c]) << COUNT_SHIFT);
        end else if (phase_a && i_admit && (i_admit_class == class_id_t'(c))) begin
          admit_count_r[c] <= admit_count_r[c] + 1'b1;
        end
      end
    end
  end

  // Sum the meters of each priority
  always_comb begin
    sum_low  = '0;
    sum_high = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (HIGH_MASK[c]) begin
        sum_high = sum_high + SUM_W'(meter_r[c]);
      end else begin
        sum_low = sum_low + SUM_W'(meter_r[c]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    sum_low_r  <= sum_low;
    sum_high_r <= sum_high;
  end

  sqm_loss_calib_divider #(
      .SUM_W(SUM_W)
  ) u_divider (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (divider_start),
      .i_ratio   (i_target_ratio),
      .i_sum_low (sum_low),
      .i_sum_high(sum_high),
      .o_busy    (divider_busy),
      .o_quotient(quotient)
  );

  // Choose the discard priority
  assign cnt_wide      = CNT_WIDE_W'(signed'(cnt_r));
  assign lw_wide       = CNT_WIDE_W'(lw_r);
  assign cnt_low       = cnt_wide + ONE_WIDE;
  assign cnt_high      = cnt_wide - lw_wide;
  assign o_want_low    = (cnt_low <= lw_wide);

  assign eligible_low  = |(i_eligible & LOW_MASK);
  assign eligible_high = |(i_eligible & HIGH_MASK);
  assign wanted_high   = !i_discard_threshold && !o_want_low;
  assign fallback      = wanted_high ? !eligible_high : !eligible_low;
  assign discard_high  = wanted_high ^ fallback;

  // Step the counter, clamping only after a fallback
  always_comb begin
    cnt_step    = discard_high ? cnt_high : cnt_low;
    cnt_clamped = cnt_step;
    if (cnt_step > lw_wide) begin
      cnt_clamped = lw_wide;
    end else if (cnt_step < -lw_wide) begin
      cnt_clamped = -lw_wide;
    end
  end

  // Clamp the counter to a newly loaded weight
  always_comb begin
    quotient_wide = CNT_WIDE_W'(quotient);
    cnt_load      = cnt_wide;
    if (cnt_wide > quotient_wide) begin
      cnt_load = quotient_wide;
    end else if (cnt_wide < -quotient_wide) begin
      cnt_load = -quotient_wide;
    end
  end

  always_comb begin
    cnt_nxt = cnt_r;
    if (phase_a && i_discard_run) begin
      cnt_nxt = fallback ? CNT_W'(cnt_clamped) : CNT_W'(cnt_step);
    end else if (lw_load) begin
      cnt_nxt = CNT_W'(cnt_load);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r <= '0;
      lw_r  <= LW_ONE;
    end else begin
      cnt_r <= cnt_nxt;
      if (lw_load) begin
        lw_r <= quotient;
      end
    end
  end

  // Raise every deficit by its meter and rank the classes pairwise
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      raised[c] = WIDE_W'(signed'(deficit_r[c])) + WIDE_W'(meter_r[c]);
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int other = 0; other < NUM_CLASSES; other++) begin
        beats[c][other] = (raised[c] > raised[other]) || ((raised[c] == raised[other]) && (c <= other));
      end
    end
  end

  // Pick the eligible class that beats every other candidate
  always_comb begin
    candidates = i_eligible & (discard_high ? HIGH_MASK : LOW_MASK);
    victim     = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      winners[c] = candidates[c] && ((beats[c] | ~candidates) == '1);
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (winners[c]) begin
        victim = class_id_t'(c);
      end
    end
  end

  assign o_discard_high = discard_high;
  assign o_victim_class = victim;

  // Hold the decision for the deficit update in phase B
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_r <= 1'b0;
    end else begin
      update_r <= phase_a && i_discard_run;
    end
  end

  always_ff @(posedge i_clk) begin
    if (phase_a) begin
      update_high_r <= discard_high;
      victim_r      <= victim;
      raised_r      <= raised;
    end
  end

  // Charge the victim and clamp the deficits of its priority
  assign update_sum = update_high_r ? WIDE_W'(sum_high_r) : WIDE_W'(sum_low_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        deficit_r[c] <= '0;
      end
    end else if (update_r) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (HIGH_MASK[c] == update_high_r) begin
          wide_t charged;
          charged = raised_r[c];
          if (victim_r == class_id_t'(c)) begin
            charged = charged - update_sum;
          end
          if (charged > update_sum) begin
            charged = update_sum;
          end else if (charged < -update_sum) begin
            charged = -update_sum;
          end
          deficit_r[c] <= DEFICIT_W'(charged);
        end
      end
    end
  end

  assign o_cnt = cnt_r;
  assign o_lw = lw_r;
  assign o_meter = meter_r;
  assign o_deficit = deficit_r;

`ifndef SYNTHESIS

  // Check a victim exists for every discard
  property p_victim_found;
    @(posedge i_clk) disable iff (!i_rst_n) (phase_a && i_discard_run) |-> (winners != '0);
  endproperty
  a_victim_found :
  assert property (p_victim_found);

  // Check a threshold discard never falls back
  property p_threshold_low;
    @(posedge i_clk) disable iff (!i_rst_n)
    (phase_a && i_discard_run && i_discard_threshold) |-> !discard_high;
  endproperty
  a_threshold_low :
  assert property (p_threshold_low);

  // Check the divider finishes before the load
  property p_divider_done;
    @(posedge i_clk) disable iff (!i_rst_n) lw_load |-> !divider_busy;
  endproperty
  a_divider_done :
  assert property (p_divider_done);

  // Check the counter stays within one weight of zero
  property p_cnt_bound;
    @(posedge i_clk) disable iff (!i_rst_n)
    (cnt_wide <= lw_wide) && (cnt_wide > -lw_wide - ONE_WIDE);
  endproperty
  a_cnt_bound :
  assert property (p_cnt_bound);

  // Check no admission count overflows
  property p_count_bound;
    @(posedge i_clk) disable iff (!i_rst_n) admit_count_r[0] <= COUNT_W'(INTERVAL_SLOTS);
  endproperty
  a_count_bound :
  assert property (p_count_bound);

`endif

endmodule

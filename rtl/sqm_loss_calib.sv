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
    output logic      [NUM_CLASSES-1:0] o_victim_onehot,
    output logic      [      CNT_W-1:0] o_cnt,
    output logic      [       LW_W-1:0] o_lw,
    output logic      [    METER_W-1:0] o_meter            [NUM_CLASSES],
    output logic      [  DEFICIT_W-1:0] o_deficit          [NUM_CLASSES],
    output logic      [      CNT_W-1:0] o_cnt_nxt,
    output logic      [  DEFICIT_W-1:0] o_deficit_nxt      [NUM_CLASSES]
);

  localparam int unsigned SLOT_W = $clog2(INTERVAL_SLOTS);
  localparam int unsigned SUM_W = METER_W + 2;
  localparam int unsigned WIDE_W = DEFICIT_W + 2;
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
  typedef logic [DEFICIT_W-1:0] deficit_t;

  logic                        phase_a;
  logic                        phase_b;

  logic      [     SLOT_W-1:0] slot_r;
  logic                        interval_seen_r;
  logic                        interval_end_r;
  logic                        load_slot;
  logic                        lw_load;
  logic                        divider_start;

  logic      [    METER_W-1:0] meter           [NUM_CLASSES];
  logic      [    METER_W-1:0] meter_nxt       [NUM_CLASSES];
  logic      [      SUM_W-1:0] sum             [          2];

  logic                        divider_busy;
  logic      [       LW_W-1:0] quotient;

  logic                        want_low;
  logic                        eligible_low;
  logic                        eligible_high;
  logic                        wanted_high;
  logic                        fallback;
  logic                        discard_high;

  wide_t                       limit           [          2];
  deficit_t                    limit_neg       [          2];
  deficit_t                    deficit_r       [NUM_CLASSES];
  wide_t                       raised_r        [NUM_CLASSES];
  logic      [NUM_CLASSES-1:0] beats           [NUM_CLASSES];
  logic      [NUM_CLASSES-1:0] winners         [          2];
  logic      [NUM_CLASSES-1:0] victim;
  class_id_t                   victim_class;

  deficit_t                    spared          [NUM_CLASSES];
  deficit_t                    charged         [NUM_CLASSES];
  deficit_t                    spared_r        [NUM_CLASSES];
  deficit_t                    charged_r       [NUM_CLASSES];
  logic      [NUM_CLASSES-1:0] touched_r;
  logic      [NUM_CLASSES-1:0] victim_r;
  deficit_t                    deficit_nxt     [NUM_CLASSES];

  assign phase_a       = i_init_done && !i_slot_phase;
  assign phase_b       = i_init_done && i_slot_phase;

  // Track the slot within the interval
  assign load_slot     = interval_seen_r && (slot_r == LOAD_SLOT);
  assign lw_load       = phase_b && load_slot;
  assign divider_start = phase_a && interval_seen_r && (slot_r == '0);

  // Flag the phase B that ends an interval from the phase A before it
  // A register keeps the phase inputs off the meter select.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      interval_end_r <= 1'b0;
    end else begin
      interval_end_r <= phase_a && (slot_r == LAST_SLOT);
    end
  end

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

  // Meters and their sums
  sqm_loss_calib_meter #(
      .NUM_DELAY_CLASSES(NUM_DELAY_CLASSES)
  ) u_meter (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_phase_a     (phase_a),
      .i_interval_end(interval_end_r),
      .i_admit       (i_admit),
      .i_admit_class (i_admit_class),
      .o_meter       (meter),
      .o_meter_nxt   (meter_nxt),
      .o_sum         (sum)
  );

  sqm_loss_calib_divider #(
      .SUM_W(SUM_W)
  ) u_divider (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (divider_start),
      .i_ratio   (i_target_ratio),
      .i_sum_low (sum[0]),
      .i_sum_high(sum[1]),
      .o_busy    (divider_busy),
      .o_quotient(quotient)
  );

  // Choose the discard priority
  assign eligible_low  = |(i_eligible & LOW_MASK);
  assign eligible_high = |(i_eligible & HIGH_MASK);
  assign wanted_high   = !i_discard_threshold && !want_low;
  assign fallback      = wanted_high ? !eligible_high : !eligible_low;
  assign discard_high  = wanted_high ^ fallback;

  sqm_loss_calib_counter u_counter (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_phase_a     (phase_a),
      .i_phase_b     (phase_b),
      .i_load_slot   (load_slot),
      .i_quotient    (quotient),
      .i_discard_run (i_discard_run),
      .i_discard_high(discard_high),
      .i_fallback    (fallback),
      .o_want_low    (want_low),
      .o_cnt         (o_cnt),
      .o_lw          (o_lw),
      .o_cnt_nxt     (o_cnt_nxt)
  );

  // Rank the raised deficits of each priority pairwise, ties to the lower class
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      beats[c] = '0;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int other = c + 2; other < NUM_CLASSES; other += 2) begin
        beats[c][other] = (raised_r[c] >= raised_r[other]);
        beats[other][c] = !beats[c][other];
      end
    end
  end

  // Pick the eligible class of each priority that beats every other one
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic [NUM_CLASSES-1:0] candidates;
      candidates = i_eligible & (p == 1 ? HIGH_MASK : LOW_MASK);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        winners[p][c] = candidates[c] && ((beats[c] | ~candidates | (NUM_CLASSES'(1) << c)) == '1);
      end
    end
    victim       = discard_high ? winners[1] : winners[0];
    victim_class = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (victim[c]) begin
        victim_class = class_id_t'(c);
      end
    end
  end

  assign o_want_low      = want_low;
  assign o_discard_high  = discard_high;
  assign o_victim_class  = victim_class;
  assign o_victim_onehot = victim;

  // Compute both deficit outcomes of a discard, spared and charged
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      limit[p]     = wide_t'(sum[p]);
      limit_neg[p] = -deficit_t'(sum[p]);
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      wide_t sum_c;
      sum_c     = limit[c%2];
      spared[c] = deficit_t'(raised_r[c]);
      if (raised_r[c] > sum_c) begin
        spared[c] = deficit_t'(sum[c%2]);
      end else if (raised_r[c] + sum_c < 0) begin
        spared[c] = limit_neg[c%2];
      end
      charged[c] = deficit_t'(raised_r[c] - sum_c);
      if (raised_r[c] > (sum_c <<< 1)) begin
        charged[c] = deficit_t'(sum[c%2]);
      end else if (raised_r[c] < 0) begin
        charged[c] = limit_neg[c%2];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      touched_r <= '0;
      victim_r  <= '0;
    end else if (phase_a) begin
      touched_r <= i_discard_run ? (discard_high ? HIGH_MASK : LOW_MASK) : '0;
      victim_r  <= victim;
    end
  end

  always_ff @(posedge i_clk) begin
    if (phase_a) begin
      spared_r  <= spared;
      charged_r <= charged;
    end
  end

  // Apply the discard and raise each deficit by the meter in force next
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      deficit_nxt[c] = deficit_r[c];
      if (touched_r[c]) begin
        deficit_nxt[c] = victim_r[c] ? charged_r[c] : spared_r[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        deficit_r[c] <= '0;
        raised_r[c]  <= '0;
      end
    end else if (phase_b) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        deficit_r[c] <= deficit_nxt[c];
        raised_r[c]  <= wide_t'(signed'(deficit_nxt[c])) + wide_t'(meter_nxt[c]);
      end
    end
  end

  assign o_meter   = meter;
  assign o_deficit = deficit_r;

  // Give the deficits of the next cycle to the register reads
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      o_deficit_nxt[c] = deficit_r[c];
      if (!i_rst_n) begin
        o_deficit_nxt[c] = '0;
      end else if (phase_b) begin
        o_deficit_nxt[c] = deficit_nxt[c];
      end
    end
  end

`ifndef SYNTHESIS

  // Check the registered interval end
  property p_interval_end;
    @(posedge i_clk) disable iff (!i_rst_n) interval_end_r == (phase_b && (slot_r == LAST_SLOT));
  endproperty
  a_interval_end :
  assert property (p_interval_end);

  // Check the values of the next cycle
  property p_next_cnt;
    @(posedge i_clk) disable iff (!i_rst_n) o_cnt == $past(
        o_cnt_nxt
    );
  endproperty
  a_next_cnt :
  assert property (p_next_cnt);

  deficit_t deficit_nxt_r [NUM_CLASSES];
  logic     classes_match;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      deficit_nxt_r[c] <= o_deficit_nxt[c];
    end
  end

  always_comb begin
    classes_match = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (o_deficit[c] != deficit_nxt_r[c]) begin
        classes_match = 1'b0;
      end
    end
  end

  property p_next_classes;
    @(posedge i_clk) disable iff (!i_rst_n) classes_match;
  endproperty
  a_next_classes :
  assert property (p_next_classes);

  // Check a victim exists for every discard
  property p_victim_found;
    @(posedge i_clk) disable iff (!i_rst_n) (phase_a && i_discard_run) |-> $onehot(
        victim
    );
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

  // Check every raised deficit matches its deficit and meter
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_check_raised
    property p_raised;
      @(posedge i_clk) disable iff (!i_rst_n)
      raised_r[c] == wide_t'(signed'(deficit_r[c])) + wide_t'(meter[c]);
    endproperty
    a_raised :
    assert property (p_raised);
  end

`endif

endmodule

// Load meters and their sums

module sqm_loss_calib_meter
  import sqm_pkg::*;
#(
    parameter  int unsigned NUM_DELAY_CLASSES = 4,
    localparam int unsigned NUM_CLASSES       = 2 * NUM_DELAY_CLASSES,
    localparam int unsigned SUM_W             = METER_W + 2
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_phase_a,
    input  logic                    i_interval_end,
    input  logic                    i_admit,
    input  class_id_t               i_admit_class,
    output logic      [METER_W-1:0] o_meter       [NUM_CLASSES],
    output logic      [METER_W-1:0] o_meter_nxt   [NUM_CLASSES],
    output logic      [  SUM_W-1:0] o_sum         [          2]
);

  localparam int unsigned COUNT_W = $clog2(INTERVAL_SLOTS) + 1;
  localparam int unsigned COUNT_SHIFT = 6;
  localparam int unsigned PAIRS = 2;
  localparam logic [METER_W-1:0] METER_UNIT = METER_W'(1) << COUNT_SHIFT;
  localparam logic [SUM_W-1:0] SUM_UNIT = SUM_W'(1) << COUNT_SHIFT;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [METER_W-1:0] meter_t;
  typedef logic [SUM_W-1:0] sum_t;

  logic   [NUM_CLASSES-1:0] admit_onehot;
  logic   [NUM_CLASSES-1:0] admitted_r;
  logic   [            1:0] priority_admitted_r;
  count_t                   count_r             [NUM_CLASSES];
  count_t                   priority_count_r    [          2];
  meter_t                   meter_r             [NUM_CLASSES];
  meter_t                   meter_nxt           [NUM_CLASSES];
  sum_t                     sum_r               [          2];
  sum_t                     sum_nxt             [          2];

  meter_t                   aged_r              [NUM_CLASSES];
  meter_t                   aged_plus_r         [NUM_CLASSES];
  meter_t                   meter_next_r        [NUM_CLASSES];
  meter_t                   meter_plus_r        [NUM_CLASSES];
  sum_t                     aged_padded         [MAX_CLASSES];
  sum_t                     pair_r              [          2] [PAIRS];
  sum_t                     aged_sum_r          [          2];
  sum_t                     aged_sum_plus_r     [          2];
  sum_t                     sum_next_r          [          2];
  sum_t                     sum_plus_r          [          2];

  if (NUM_CLASSES > MAX_CLASSES) begin : g_too_many_classes
    $error("sqm_loss_calib_meter sums at most %0d classes", MAX_CLASSES);
  end

  // Count admissions per class and per loss priority
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      admit_onehot[c] = i_admit && (i_admit_class == class_id_t'(c));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admitted_r          <= '0;
      priority_admitted_r <= '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        count_r[c] <= '0;
      end
      for (int p = 0; p < 2; p++) begin
        priority_count_r[p] <= '0;
      end
    end else if (i_interval_end) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        count_r[c] <= '0;
      end
      for (int p = 0; p < 2; p++) begin
        priority_count_r[p] <= '0;
      end
    end else if (i_phase_a) begin
      admitted_r          <= admit_onehot;
      priority_admitted_r <= {i_admit && i_admit_class[0], i_admit && !i_admit_class[0]};
      for (int c = 0; c < NUM_CLASSES; c++) begin
        count_r[c] <= count_r[c] + count_t'(admit_onehot[c]);
      end
      for (int p = 0; p < 2; p++) begin
        priority_count_r[p] <= priority_count_r[p] + count_t'(i_admit && (i_admit_class[0] == 1'(p)));
      end
    end
  end

  // Prepare the next meters and sums while the interval runs.
  // The meters change only at an interval end, so each step below settles a
  // few cycles after it. The last slot's admission picks the plus variant.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      aged_r[c]       <= meter_r[c] - (meter_r[c] >> 2);
      aged_plus_r[c]  <= aged_r[c] + METER_UNIT;
      meter_next_r[c] <= aged_r[c] + (meter_t'(count_r[c]) << COUNT_SHIFT);
      meter_plus_r[c] <= aged_plus_r[c] + (meter_t'(count_r[c]) << COUNT_SHIFT);
    end
  end

  always_comb begin
    for (int c = 0; c < MAX_CLASSES; c++) begin
      aged_padded[c] = (c < NUM_CLASSES) ? sum_t'(aged_r[c%NUM_CLASSES]) : '0;
    end
  end

  // Add the aged meters of each priority in two steps
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < 2; p++) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        pair_r[p][pair] <= aged_padded[4*pair+p] + aged_padded[4*pair+2+p];
      end
      aged_sum_r[p]      <= pair_r[p][0] + pair_r[p][1];
      aged_sum_plus_r[p] <= aged_sum_r[p] + SUM_UNIT;
      sum_next_r[p]      <= aged_sum_r[p] + (sum_t'(priority_count_r[p]) << COUNT_SHIFT);
      sum_plus_r[p]      <= aged_sum_plus_r[p] + (sum_t'(priority_count_r[p]) << COUNT_SHIFT);
    end
  end

  // Select the meters and sums of the next interval
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      meter_nxt[c] = meter_r[c];
      if (i_interval_end) begin
        meter_nxt[c] = admitted_r[c] ? meter_plus_r[c] : meter_next_r[c];
      end
    end
    for (int p = 0; p < 2; p++) begin
      sum_nxt[p] = sum_r[p];
      if (i_interval_end) begin
        sum_nxt[p] = priority_admitted_r[p] ? sum_plus_r[p] : sum_next_r[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        meter_r[c] <= '0;
      end
      for (int p = 0; p < 2; p++) begin
        sum_r[p] <= '0;
      end
    end else begin
      meter_r <= meter_nxt;
      sum_r   <= sum_nxt;
    end
  end

  assign o_meter     = meter_r;
  assign o_meter_nxt = meter_nxt;
  assign o_sum       = sum_r;

`ifndef SYNTHESIS

  sum_t meter_total[2];

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      meter_total[p] = '0;
      for (int c = p; c < NUM_CLASSES; c += 2) begin
        meter_total[p] = meter_total[p] + sum_t'(meter_r[c]);
      end
    end
  end

  // Check each sum matches its meters
  property p_sum_matches;
    @(posedge i_clk) disable iff (!i_rst_n) (sum_r[0] == meter_total[0]) && (sum_r[1] == meter_total[1]);
  endproperty
  a_sum_matches :
  assert property (p_sum_matches);

  // Check the prepared meters against the update rule
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_check_meter
    property p_meter_update;
      @(posedge i_clk) disable iff (!i_rst_n)
      i_interval_end |->
        (meter_nxt[c] == meter_r[c] - (meter_r[c] >> 2) + (meter_t'(count_r[c]) << COUNT_SHIFT));
    endproperty
    a_meter_update :
    assert property (p_meter_update);
  end

  // Check no admission count overflows
  property p_count_bound;
    @(posedge i_clk) disable iff (!i_rst_n)
    (priority_count_r[0] <= count_t'(INTERVAL_SLOTS)) && (priority_count_r[1] <= count_t'(INTERVAL_SLOTS));
  endproperty
  a_count_bound :
  assert property (p_count_bound);

`endif

endmodule

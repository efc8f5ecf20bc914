// Loss calibration unit testbench

module tb_loss_calib;
  import sqm_pkg::*;
  import loss_calib_model_pkg::*;

  parameter int unsigned NUM_DELAY_CLASSES = 4;
  localparam int unsigned NUM_CLASSES = 2 * NUM_DELAY_CLASSES;
  localparam int unsigned SUM_W = METER_W + 2;
  localparam longint SUM_MAX = (64'd1 << SUM_W) - 1;
  localparam int unsigned DIVIDER_BUDGET = 2 * LW_LOAD_DELAY - 1;
  localparam real TOLERANCE = 1.0 / 1024.0;
  localparam longint DEFICIT_LIMIT = longint'(1) << (DEFICIT_W - 1);

  logic                        clk;
  logic                        rst_n;
  logic                        init_done;
  logic                        slot_phase;
  logic      [    RATIO_W-1:0] target_ratio;
  logic                        admit;
  class_id_t                   admit_class;
  logic      [NUM_CLASSES-1:0] eligible;
  logic                        discard_run;
  logic                        discard_threshold;
  logic                        want_low;
  logic                        discard_high;
  class_id_t                   victim_class;
  logic      [NUM_CLASSES-1:0] victim_onehot;
  logic      [      CNT_W-1:0] cnt;
  logic      [       LW_W-1:0] lw;
  logic      [    METER_W-1:0] meter             [NUM_CLASSES];
  logic      [  DEFICIT_W-1:0] deficit           [NUM_CLASSES];

  logic                        div_rst_n;
  logic                        div_start;
  logic      [    RATIO_W-1:0] div_ratio;
  logic      [      SUM_W-1:0] div_low;
  logic      [      SUM_W-1:0] div_high;
  logic                        div_busy;
  logic      [       LW_W-1:0] div_quotient;

  sqm_loss_calib #(
      .NUM_DELAY_CLASSES(NUM_DELAY_CLASSES)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_init_done        (init_done),
      .i_slot_phase       (slot_phase),
      .i_target_ratio     (target_ratio),
      .i_admit            (admit),
      .i_admit_class      (admit_class),
      .i_eligible         (eligible),
      .i_discard_run      (discard_run),
      .i_discard_threshold(discard_threshold),
      .o_want_low         (want_low),
      .o_discard_high     (discard_high),
      .o_victim_class     (victim_class),
      .o_victim_onehot    (victim_onehot),
      .o_cnt              (cnt),
      .o_lw               (lw),
      .o_meter            (meter),
      .o_deficit          (deficit)
  );

  sqm_loss_calib_divider #(
      .SUM_W(SUM_W)
  ) u_divider (
      .i_clk     (clk),
      .i_rst_n   (div_rst_n),
      .i_start   (div_start),
      .i_ratio   (div_ratio),
      .i_sum_low (div_low),
      .i_sum_high(div_high),
      .o_busy    (div_busy),
      .o_quotient(div_quotient)
  );

  int unsigned seed;
  longint cycle;
  int errors;
  int checks;
  int divisions;
  int loads;
  int saturated_loads;
  int zero_loads;
  int fallbacks;
  int counter_clamps;
  int deficit_clamps;
  int load_slot_discards;
  int load_slot_fallbacks;
  int load_clamps;
  real worst_error;
  loss_calib_model model;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Report one mismatch
  task automatic fail(input string what, input longint expected, input longint seen);
    errors++;
    if (errors <= 20) begin
      $display("FAIL seed=%0d cycle=%0d slot=%0d %s expected=%0d seen=%0d", seed, cycle,
               model.slot, what, expected, seen);
    end
  endtask

  task automatic expect_equal(input string what, input longint expected, input longint seen);
    checks++;
    if (expected != seen) begin
      fail(what, expected, seen);
    end
  endtask

  // Check a weight against the double-precision value
  task automatic check_precision(input string what, input longint ratio, input longint low,
                                 input longint high, input longint weight);
    real exact;
    real error;
    if (high == 0) begin
      expect_equal({what, " saturated"}, WEIGHT_MAX, weight);
      return;
    end
    exact = loss_weight_real(ratio, low, high);
    if (exact >= real'(WEIGHT_MAX) / real'(ONE)) begin
      expect_equal({what, " saturated"}, WEIGHT_MAX, weight);
      return;
    end
    error = exact - real'(weight) / real'(ONE);
    if (error < 0.0) begin
      error = -error;
    end
    if (error > worst_error) begin
      worst_error = error;
    end
    checks++;
    if (error > TOLERANCE) begin
      $display("FAIL seed=%0d cycle=%0d %s ratio=%0d low=%0d high=%0d double=%f seen=%0d", seed,
               cycle, what, ratio, low, high, exact, weight);
      errors++;
    end
  endtask

  // Run one division and compare it with the model
  task automatic divide(input longint ratio, input longint low, input longint high);
    int waited = 0;
    @(negedge clk);
    div_ratio = RATIO_W'(ratio);
    div_low   = SUM_W'(low);
    div_high  = SUM_W'(high);
    div_start = 1'b1;
    @(negedge clk);
    div_start = 1'b0;
    // Stop waiting past the budget so that a divider that hangs fails the run
    while (div_busy && waited <= int'(DIVIDER_BUDGET)) begin
      @(negedge clk);
      waited++;
    end
    divisions++;
    if (waited + 1 > int'(DIVIDER_BUDGET)) begin
      fail("divider cycles", DIVIDER_BUDGET, waited + 1);
    end
    expect_equal($sformatf("quotient ratio=%0d low=%0d high=%0d", ratio, low, high), loss_weight(
                 ratio, low, high), div_quotient);
    check_precision("divider", ratio, low, high, div_quotient);
  endtask

  function automatic longint random_bits(input int width);
    longint value;
    value = {$urandom(), $urandom()};
    width = $urandom_range(width, 1);
    return value & ((64'd1 << width) - 1);
  endfunction

  task automatic test_divider(input int random_cases);
    longint ratios[] = '{0, 1, 255, 256, 16'h0800, 16'h8000, 16'hFFFF};
    longint sums  [] = '{0, 1, 2, 3, 255, 65536, SUM_MAX - 1, SUM_MAX};
    longint ratio;
    longint low;
    longint high;
    $display("divider: extreme operands");
    div_rst_n = 1'b0;
    div_start = 1'b0;
    repeat (2) @(negedge clk);
    div_rst_n = 1'b1;
    expect_equal("divider reset quotient", ONE, div_quotient);
    foreach (ratios[r]) begin
      foreach (sums[l]) begin
        foreach (sums[h]) begin
          divide(ratios[r], sums[l], sums[h]);
        end
      end
    end

    $display("divider: quotients around the saturation point");
    for (int i = 0; i < 2000; i++) begin
      ratio = random_bits(RATIO_W);
      low   = random_bits(SUM_W);
      high  = (ratio * low * 256) / WEIGHT_MAX + longint'($urandom_range(2)) - 1;
      if (high < 0 || high > SUM_MAX) begin
        high = SUM_MAX;
      end
      divide(ratio, low, high);
    end

    $display("divider: %0d random operands", random_cases);
    for (int i = 0; i < random_cases; i++) begin
      divide(random_bits(RATIO_W), random_bits(SUM_W), random_bits(SUM_W));
    end
    $display("divider: %0d divisions, worst error %e", divisions, worst_error);
  endtask

  // Keep the model's event counts across resets
  task automatic collect();
    fallbacks += model.fallbacks;
    counter_clamps += model.counter_clamps;
    deficit_clamps += model.deficit_clamps;
  endtask

  // Compare the visible state with the model
  task automatic compare_state();
    expect_equal("CNT", model.cnt, longint'(signed'(cnt)));
    expect_equal("LW", model.lw, longint'(lw));
    for (int c = 0; c < NUM_CLASSES; c++) begin
      expect_equal($sformatf("METER[%0d]", c), model.meter[c], longint'(meter[c]));
      expect_equal($sformatf("DEFICIT[%0d]", c), model.deficit[c], longint'(signed'(deficit[c])));
    end
  endtask

  // Traffic shape of one run of slots
  typedef struct {
    string name;
    int    load[NUM_CLASSES];
    int    presence[NUM_CLASSES];
    int    discard_percent;
    int    threshold_percent;
    bit    random_ratio;
    bit    load_burst;
  } shape_t;

  task automatic start_init(input int cycles);
    init_done  = 1'b0;
    slot_phase = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      admit       = 1'($urandom());
      discard_run = 1'($urandom());
      eligible    = NUM_CLASSES'($urandom());
    end
  endtask

  // Step slots through the unit and the model side by side
  task automatic run_slots(input shape_t shape, input longint slots, input longint reset_at);
    bit     flags           [];
    bit     burst;
    bit     model_want_low;
    int     hidden_priority;
    bit     load_slot;
    longint cnt_before;
    bit     high;
    bit     any_eligible;
    bit     low_eligible;
    int     victim;
    int     total;
    int     pick;
    longint progress;
    flags = new[NUM_CLASSES];
    total = 0;
    foreach (shape.load[c]) begin
      total += shape.load[c];
    end
    $display("slots: %s, %0d slots from slot %0d", shape.name, slots, model.slot);
    for (longint s = 0; s < slots; s++) begin
      if (s == reset_at) begin
        $display("slots: reset at slot %0d", model.slot);
        @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        collect();
        model.reset();
        start_init(7);
      end

      // Phase A
      @(negedge clk);
      init_done  = 1'b1;
      slot_phase = 1'b0;
      cnt_before = model.cnt;
      if (model.start_slot(longint'(target_ratio)) && model.slot >= SLOTS_PER_INTERVAL) begin
        load_clamps += int'(model.cnt != cnt_before);
        loads++;
        saturated_loads += int'(model.lw == WEIGHT_MAX);
        zero_loads += int'(model.lw == 0);
        check_precision("loaded LW", model.pending_ratio, model.pending_low, model.pending_high,
                        longint'(lw));
        $display("slots: slot %0d loaded LW=%0d (%f) from ratio=%0d low=%0d high=%0d", model.slot,
                 model.lw, real'(model.lw) / real'(ONE), model.pending_ratio, model.pending_low,
                 model.pending_high);
      end
      compare_state();

      // Crowd the slots before a weight load with discards
      load_slot = (model.slot >= SLOTS_PER_INTERVAL) &&
          (model.slot % SLOTS_PER_INTERVAL == LOAD_DELAY_SLOTS - 1);
      burst = shape.load_burst && (model.slot % SLOTS_PER_INTERVAL >= LOAD_DELAY_SLOTS - 4) &&
          (model.slot % SLOTS_PER_INTERVAL < LOAD_DELAY_SLOTS);
      hidden_priority = $urandom_range(3);
      any_eligible = 0;
      low_eligible = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        flags[c] = burst ? 1'($urandom()) : ($urandom_range(99) < shape.presence[c]);
        // Leave one priority without an eligible class in half the crowded slots
        if (burst && (hidden_priority == c % 2)) begin
          flags[c] = 1'b0;
        end
        eligible[c] = flags[c];
        any_eligible |= flags[c];
        if (c % 2 == 0) begin
          low_eligible |= flags[c];
        end
      end

      admit = 1'b0;
      admit_class = '0;
      if (total > 0 && $urandom_range(99) < 95) begin
        pick = $urandom_range(total - 1);
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (pick >= 0 && pick < shape.load[c]) begin
            admit = 1'b1;
            admit_class = class_id_t'(c);
          end
          pick -= shape.load[c];
        end
      end

      discard_threshold = 1'b0;
      discard_run = 1'b0;
      if ((burst || $urandom_range(99) < shape.discard_percent) && any_eligible) begin
        discard_run = 1'b1;
        if ($urandom_range(99) < shape.threshold_percent && model.want_low() && low_eligible) begin
          discard_threshold = 1'b1;
        end
      end
      #1;

      model_want_low = model.want_low();
      expect_equal("want_low", model_want_low, want_low);
      if (discard_run) begin
        victim = model.discard(discard_threshold, flags, high);
        expect_equal("discard_high", high, discard_high);
        expect_equal("victim_class", victim, victim_class);
        expect_equal("victim_onehot", longint'(1) << victim, victim_onehot);
        if (load_slot) begin
          load_slot_discards++;
          load_slot_fallbacks += int'(high != (!discard_threshold && !model_want_low));
        end
      end
      if (admit) begin
        model.admit(admit_class);
      end
      foreach (model.deficit[c]) begin
        if (model.deficit[c] >= DEFICIT_LIMIT || model.deficit[c] < -DEFICIT_LIMIT) begin
          fail("deficit range", 0, model.deficit[c]);
        end
      end

      // Phase B, where the step inputs carry no meaning
      @(negedge clk);
      slot_phase  = 1'b1;
      admit       = 1'($urandom());
      admit_class = class_id_t'($urandom_range(NUM_CLASSES - 1));
      discard_run = 1'($urandom());
      eligible    = NUM_CLASSES'($urandom());
      if (shape.load_burst && (model.slot % SLOTS_PER_INTERVAL == 0)) begin
        target_ratio = RATIO_W'($urandom_range(1 << $urandom_range(16)));
      end else if (shape.random_ratio && $urandom_range(4095) == 0) begin
        target_ratio = RATIO_W'($urandom());
      end
      model.end_slot();

      progress = model.slot % SLOTS_PER_INTERVAL;
      if (progress == 0) begin
        $display("slots: interval %0d done, %0d checks, %0d errors",
                 model.slot / SLOTS_PER_INTERVAL, checks, errors);
      end
    end
  endtask

  function automatic shape_t make_shape(input string name, input int discard_percent,
                                        input int threshold_percent, input bit random_ratio);
    shape_t shape;
    shape.name = name;
    shape.discard_percent = discard_percent;
    shape.threshold_percent = threshold_percent;
    shape.random_ratio = random_ratio;
    shape.load_burst = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      shape.load[c] = 0;
      shape.presence[c] = 60;
    end
    return shape;
  endfunction

  task automatic test_slots(input longint interval_count);
    shape_t shape;
    longint interval = SLOTS_PER_INTERVAL;

    rst_n = 1'b0;
    target_ratio = 16'h0800;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model.reset();
    start_init(11);
    compare_state();

    // Random loads, with a reset under traffic
    shape = make_shape("random loads", 40, 50, 1);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      shape.load[c] = $urandom_range(100);
      shape.presence[c] = $urandom_range(100);
    end
    run_slots(shape, interval + 1000, -1);
    run_slots(shape, interval * 2, longint'($urandom_range(int'(interval) - 1)));
    run_slots(shape, interval * interval_count, -1);

    // Only low classes offered after a reset, so the weight saturates
    shape = make_shape("low load only", 50, 30, 0);
    target_ratio = 16'h8000;
    for (int c = 0; c < NUM_CLASSES; c += 2) begin
      shape.load[c] = c + 1;
    end
    run_slots(shape, interval * 2, 0);

    // Only high classes offered after a reset, so the weight is zero
    shape = make_shape("high load only", 50, 0, 0);
    for (int c = 1; c < NUM_CLASSES; c += 2) begin
      shape.load[c] = c;
    end
    run_slots(shape, interval * 2, 0);

    // One class takes every slot, driving its meter to the top
    shape = make_shape("one high class", 60, 0, 0);
    target_ratio = 16'hFFFF;
    shape.load[NUM_CLASSES-1] = 1;
    shape.presence[0] = 5;
    run_slots(shape, interval * 8, -1);

    // One low class against a trickle of high load
    shape = make_shape("low against a trickle", 60, 20, 0);
    shape.load[0] = 5000;
    shape.load[NUM_CLASSES-1] = 1;
    shape.presence[NUM_CLASSES-1] = 3;
    run_slots(shape, interval * 6, -1);

    // Discards in the slots before every weight load, with a new ratio each interval
    shape = make_shape("discards at weight loads", 30, 40, 0);
    shape.load_burst = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      shape.load[c] = $urandom_range(100);
    end
    run_slots(shape, interval * 24, -1);

    // Nothing admitted, so every meter decays to zero
    shape = make_shape("no load", 30, 0, 1);
    run_slots(shape, interval * 12, -1);
  endtask

  initial begin
    longint intervals;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("intervals=%d", intervals)) begin
      intervals = 4;
    end
    void'($urandom(seed));
    $display("tb_loss_calib: seed %0d, %0d delay classes", seed, NUM_DELAY_CLASSES);
    cycle = 0;
    errors = 0;
    checks = 0;
    divisions = 0;
    loads = 0;
    saturated_loads = 0;
    zero_loads = 0;
    fallbacks = 0;
    counter_clamps = 0;
    deficit_clamps = 0;
    load_slot_discards = 0;
    load_slot_fallbacks = 0;
    load_clamps = 0;
    worst_error = 0.0;
    model = new(NUM_CLASSES);

    rst_n = 1'b0;
    init_done = 1'b0;
    slot_phase = 1'b0;
    target_ratio = '0;
    admit = 1'b0;
    admit_class = '0;
    eligible = '0;
    discard_run = 1'b0;
    discard_threshold = 1'b0;

    test_divider(20000);
    test_slots(intervals);
    collect();

    $display("tb_loss_calib: %0d checks, %0d divisions, %0d weight loads, worst error %e", checks,
             divisions, loads, worst_error);
    $display(
        "tb_loss_calib: %0d saturated and %0d zero weights, %0d fallbacks, %0d counter clamps, %0d deficit clamps",
        saturated_loads, zero_loads, fallbacks, counter_clamps, deficit_clamps);
    $display("tb_loss_calib: %0d discards and %0d fallbacks in load slots, %0d load clamps",
             load_slot_discards, load_slot_fallbacks, load_clamps);
    if (saturated_loads == 0 || zero_loads == 0 || fallbacks == 0 || counter_clamps == 0 ||
        deficit_clamps == 0 || load_slot_discards == 0 || load_slot_fallbacks == 0 ||
        load_clamps == 0) begin
      $display("FAIL seed=%0d a case the test must reach was never reached", seed);
      errors++;
    end
    if (errors == 0 && loads > 0) begin
      $display("PASS tb_loss_calib seed=%0d", seed);
    end else begin
      $display("FAIL tb_loss_calib seed=%0d errors=%0d", seed, errors);
    end
    $finish;
  end

endmodule

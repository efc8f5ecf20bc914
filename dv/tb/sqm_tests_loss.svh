// Slushy-QM loss accuracy tests

`include "sqm_loss_checker.svh"

sqm_loss_checker loss_checker = new(NUM_CLASSES);

// Feed the checker every cycle
always @(posedge clk) begin
  if (!rst_n) loss_checker.measuring = 0;
  else
    loss_checker.sample(enq_valid && enq_ready, enq_flow, enq_length, enq_handle,
                        tx_valid && tx_ready, tx_length, tx_flow, tx_handle,
                        disc_valid && disc_ready, disc_reason <= 3'd1, disc_flow, disc_handle);
end

localparam int unsigned LOSS_INTERVAL_SLOTS = 32768;
localparam int unsigned LOSS_LOAD_SLOTS = 32;
localparam real LOSS_RATIO_TOLERANCE = 0.05;
localparam real LOSS_CLASS_TOLERANCE = 0.10;
localparam real LOSS_SHARE_TOLERANCE = 0.05;
localparam int unsigned LOSS_SHARE_MIN_DISCARDS = 200;
localparam real LOSS_WEIGHT_TOLERANCE = 1.0 / 1024.0;

// Loss weight checks of the run
int unsigned loss_weight_checks = 0;
real loss_weight_worst = 0.0;

// Read LW and the meters over APB after a load and check them
task automatic check_loss_weight(int unsigned ratio, int unsigned interval);
  logic [31:0] weight;
  logic [31:0] meter;
  longint low_sum;
  longint high_sum;
  real expected;
  real error;
  low_sum  = 0;
  high_sum = 0;
  read_reg(ADDR_LOSS_WEIGHT, weight);
  for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
    read_reg(ADDR_METER + 18'(4 * c), meter);
    if (c % 2 == 0) low_sum += meter;
    else high_sum += meter;
  end

  // Bit-exact against the model
  if (longint'(weight) != u_scoreboard.model.loss_weight)
    tb_fail($sformatf(
            "cycle=%0d interval %0d LOSS_WEIGHT 0x%08h, model 0x%08h",
            now_cycle(),
            interval,
            weight,
            u_scoreboard.model.loss_weight
            ));

  // Against the formula in double precision from the meters read
  if (high_sum == 0) expected = real'(LW_MAX) / 65536.0;
  else expected = (real'(ratio) / 256.0) * real'(low_sum) / real'(high_sum);
  if (expected > real'(LW_MAX) / 65536.0) expected = real'(LW_MAX) / 65536.0;
  error = real'(weight) / 65536.0 - expected;
  if (error < 0.0) error = -error;
  if (error > LOSS_WEIGHT_TOLERANCE)
    tb_fail($sformatf(
            "cycle=%0d interval %0d LOSS_WEIGHT %0.6f, formula %0.6f from SL %0d and SH %0d",
            now_cycle(),
            interval,
            real'(weight) / 65536.0,
            expected,
            low_sum,
            high_sum
            ));
  if (error > loss_weight_worst) loss_weight_worst = error;
  loss_weight_checks++;
endtask

// Three flows per class at rates 1:2:4 and inverse weights to match, with
// delay class d carrying d + 1 parts of its loss priority's load
task automatic loss_setup_flows(real mix);
  int unsigned parts[3] = '{1, 2, 4};
  int unsigned delay_parts;
  int unsigned flow;
  real priority_load;
  delay_parts = NUM_DELAY_CLASSES * (NUM_DELAY_CLASSES + 1) / 2;
  for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
    write_ok(ADDR_BUCKET_SHIFT + 18'(8 * c), 14);
    write_ok(ADDR_DELAY_BOUND + 18'(8 * c), 500 * (c / 2));
    priority_load = (c % 2 == 0) ? mix / (1.0 + mix) : 1.0 / (1.0 + mix);
    foreach (parts[i]) begin
      flow = fresh_flow();
      write_ok(ADDR_FLOW + 18'(4 * flow), flow_word(1, c, 1024 / parts[i]));
      flow_ids.push_back(flow);
      u_fabric.flows.push_back(flow);
      u_fabric.shares.push_back(
          int'(1.0e6 * priority_load * real'(c / 2 + 1) / real'(delay_parts) *
                                     real'(parts[i]) / 7.0));
      loss_checker.add_flow(flow, c);
    end
  end
endtask

// Two-to-one overload at one target ratio and low-to-high mix
task automatic test_loss_ratio();  /*verilator no_inline_task*/
  int unsigned target;
  int unsigned mix_percent;
  int unsigned high_goal;
  int unsigned warmup;
  int unsigned length;
  int unsigned interval;
  int unsigned checked;
  int worst;
  longint check_slot;
  real mix;
  real bound;
  real measured;
  real spread_low;
  real spread_high;
  real spread_worst;
  real share_worst;
  bit reachable;
  bit started;
  bit share_check;
  string point;
  string verdict;

  // Point of the grid
  target = 8;
  mix_percent = 100;
  high_goal = 4000;
  warmup = 3;
  length = 160;
  share_check = !$test$plusargs("no_share_check");
  void'($value$plusargs("target=%d", target));
  void'($value$plusargs("mix_percent=%d", mix_percent));
  void'($value$plusargs("high_discards=%d", high_goal));
  void'($value$plusargs("warmup_intervals=%d", warmup));
  void'($value$plusargs("length=%d", length));
  mix = real'(mix_percent) / 100.0;
  bound = (mix < 1.0) ? 2.0 / (1.0 - mix) : 1.0e9;
  reachable = real'(target) < bound;
  point = $sformatf("target=%0d mix=%0.2f delay_classes=%0d", target, mix, NUM_DELAY_CLASSES);
  tb_note($sformatf("%s, bound %0.2f, %s", point, bound, reachable ? "reachable" : "unreachable"));

  // Configure and start the overload
  wait_init();
  write_ok(ADDR_CTRL, 1);
  write_ok(ADDR_TARGET_RATIO, target * 256);
  loss_setup_flows(mix);
  u_fabric.load_percent = 200;
  u_fabric.length_mode = 1;
  u_fabric.fixed_length = length;
  u_fabric.burst_mean = 2;
  u_mac.paced = 1;
  u_fabric.running = 1;

  // Check each loss weight load and open the window after the warm-up
  started = 0;
  interval = 1;
  forever begin
    check_slot = longint'(interval) * LOSS_INTERVAL_SLOTS + LOSS_LOAD_SLOTS + 16;
    while (u_scoreboard.model.slot < check_slot && !(started && !loss_checker.measuring))
    wait_cycles(64);
    if (started && !loss_checker.measuring) break;
    check_loss_weight(target * 256, interval);
    if (interval == warmup) begin
      loss_checker.share_min_discards = LOSS_SHARE_MIN_DISCARDS;
      loss_checker.start(high_goal, u_scoreboard.model);
      started = 1;
    end
    tb_note($sformatf(
            "interval %0d: LW %0.4f, occupancy %0d, window discards low %0d high %0d, ratio %0.3f",
            interval,
            real'(u_scoreboard.model.loss_weight) / 65536.0,
            u_scoreboard.model.occupancy,
            loss_checker.priority_count(
                0, 1
            ),
            loss_checker.priority_count(
                1, 1
            ),
            loss_checker.loss_ratio()
            ));
    interval++;
  end
  u_fabric.running = 0;

  // Results of the window
  measured = loss_checker.loss_ratio();
  spread_low = loss_checker.class_spread(0);
  spread_high = loss_checker.class_spread(1);
  share_worst = loss_checker.worst_share_error(LOSS_SHARE_MIN_DISCARDS, worst, checked);
  for (int unsigned c = 0; c < NUM_CLASSES; c++)
    tb_note($sformatf(
            "class %0d: offered %0d, discarded %0d, loss %0.5f",
            c,
            loss_checker.offered[c],
            loss_checker.discarded[c],
            loss_checker.class_loss(
                c
            )
            ));
  foreach (loss_checker.flow_id[i])
    tb_note($sformatf(
            "flow %0d class %0d: offered %0d, transmitted %0d, discarded %0d, share error %0.4f, %s",
            loss_checker.flow_id[i],
            loss_checker.flow_class[i],
            loss_checker.flow_offered[i],
            loss_checker.flow_sent[i],
            loss_checker.flow_discarded[i],
            loss_checker.share_error(
                i
            ),
            loss_checker.flow_figures(
                i
            )
            ));
  if (!reachable) verdict = "unreachable";
  else if (measured > real'(target) * (1.0 - LOSS_RATIO_TOLERANCE) &&
           measured < real'(target) * (1.0 + LOSS_RATIO_TOLERANCE))
    verdict = "pass";
  else verdict = "fail";
  $display(
      "LOSS %s measured=%0.3f bound=%0.2f ratio=%s spread_low=%0.4f spread_high=%0.4f %s", point,
      measured, bound, verdict, spread_low, spread_high,
      $sformatf(
          "flow_error=%0.4f flow_discards=%0d flows_checked=%0d lw_checks=%0d lw_error=%0.3e %s",
          share_worst, (worst < 0) ? 0 : loss_checker.flow_discarded[worst], checked,
          loss_weight_checks, loss_weight_worst,
          $sformatf("overload=%0.4f cycles=%0d", loss_checker.overload(),
                    loss_checker.stop_cycle - loss_checker.start_cycle)));

  // Acceptance of the point, where a miss lets the drain and its checks run
  if (verdict == "fail")
    tb_miss($sformatf("loss ratio %0.2f, target %0d within 5 %%", measured, target));
  spread_worst = (spread_low > spread_high) ? spread_low : spread_high;
  if (spread_worst > LOSS_CLASS_TOLERANCE)
    tb_miss($sformatf("class loss spread %0.1f %%, limit 10 %%", 100.0 * spread_worst));
  if (share_check && share_worst > LOSS_SHARE_TOLERANCE)
    tb_miss($sformatf(
            "flow share error %0.1f %% (%0d discards), limit 5 %%",
            100.0 * share_worst,
            loss_checker.flow_discarded[worst]
            ), $sformatf("flow %0d", loss_checker.flow_id[worst]));
  if (loss_weight_checks < warmup)
    tb_fail($sformatf("%s only %0d loss weight checks", point, loss_weight_checks));
  finish_test();
endtask

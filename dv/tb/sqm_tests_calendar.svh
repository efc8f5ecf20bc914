// Slushy-QM calendar order tests

// Class 0 buckets of 256 bytes at inverse weight 1, so a first packet of L
// bytes from V = 0 lands in bucket L / 256, in the upper half from L % 256 = 128
localparam int unsigned HALF_SHIFT = 16;
localparam int unsigned HALF_WINDOW = 8;

// Number of class-0 lists of zone 0 in use, and whether both halves of a bucket are
function automatic int unsigned zone0_lists();
  int unsigned count;
  count = 0;
  foreach (u_scoreboard.model.bucket_first[k]) if (k < 2 * int'(BUCKETS_PER_ZONE)) count++;
  return count;
endfunction

function automatic bit both_halves(int unsigned bucket);
  return u_scoreboard.model.bucket_first.exists(int'(2 * bucket)) &&
      u_scoreboard.model.bucket_first.exists(int'(2 * bucket + 1));
endfunction

function automatic int log_position(int unsigned handle);
  foreach (u_scoreboard.tx_log[i]) if (u_scoreboard.tx_log[i] == handle) return i;
  return -1;
endfunction

// Send one packet with a handle that the test keeps
task automatic send_kept(int unsigned flow, int unsigned length, output int unsigned handle);
  handle = pool.next_free();
  u_fabric.send(flow, length, handle);
endtask

task automatic halves_setup(output int unsigned filler);
  wait_init();
  write_ok(ADDR_CTRL, 1);
  write_ok(ADDR_BUCKET_SHIFT, HALF_SHIFT);
  filler = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * filler), flow_word(1, 1, 256));
endtask

// Both halves of bucket 1 filled behind a full head window, then drained
task automatic test_halves_drain();  /*verilator no_inline_task*/
  int unsigned filler;
  int unsigned head_flows[$];
  int unsigned lower_flows[$];
  int unsigned upper_flows[$];
  int unsigned lower_handles[$];
  int unsigned upper_handles[$];
  int unsigned handle;
  int unsigned head_count;
  int unsigned half_count;
  int unsigned rounds;
  int last_lower;
  int first_upper;
  halves_setup(filler);
  head_count = HALF_WINDOW + 2 + $urandom % 6;
  half_count = 3 + $urandom % 4;
  rounds = 4;
  for (int unsigned i = 0; i < head_count; i++) head_flows.push_back(fresh_flow());
  for (int unsigned i = 0; i < half_count; i++) begin
    lower_flows.push_back(fresh_flow());
    upper_flows.push_back(fresh_flow());
  end
  foreach (head_flows[i]) write_ok(ADDR_FLOW + 18'(4 * head_flows[i]), flow_word(1, 0, 256));
  foreach (lower_flows[i]) begin
    write_ok(ADDR_FLOW + 18'(4 * lower_flows[i]), flow_word(1, 0, 256));
    write_ok(ADDR_FLOW + 18'(4 * upper_flows[i]), flow_word(1, 0, 256));
  end
  tb_note(
      $sformatf(
      "%0d flows in bucket 0 ahead of %0d flows in each half of bucket 1", head_count, half_count));
  use_tx_credits(filler);
  u_scoreboard.keep_log = 1;
  u_scoreboard.tx_log.delete();

  // Bucket 0 first, then bucket 1 with each upper flow inserted before its lower partner
  foreach (head_flows[i]) u_fabric.send_any(head_flows[i], 64 + $urandom % 64);
  foreach (lower_flows[i]) begin
    send_kept(upper_flows[i], 384 + $urandom % 128, handle);
    upper_handles.push_back(handle);
    send_kept(lower_flows[i], 256 + $urandom % 128, handle);
    lower_handles.push_back(handle);
  end

  // Later packets restamp every flow into later buckets and both halves
  for (int unsigned n = 1; n < rounds; n++) begin
    foreach (head_flows[i]) u_fabric.send_any(head_flows[i], 64 + $urandom % 448);
    foreach (lower_flows[i]) begin
      u_fabric.send_any(upper_flows[i], 64 + $urandom % 448);
      u_fabric.send_any(lower_flows[i], 64 + $urandom % 448);
    end
  end
  wait_cycles(40);
  tb_note($sformatf(
          "cycle %0d: class 0 holds %0d packets in %0d lists, both halves of bucket 1 %s",
          now_cycle(),
          u_scoreboard.model.class_packets[0],
          zone0_lists(),
          both_halves(
              1
          ) ? "in use" : "not in use"
          ));
  if (!both_halves(1))
    tb_fail($sformatf("cycle=%0d bucket 1 does not use both halves", now_cycle()));

  // Drain with the MAC always ready
  drain_all();
  u_scoreboard.keep_log = 0;

  // Every first packet of the lower half leaves before any of the upper half
  last_lower = -1;
  first_upper = u_scoreboard.tx_log.size();
  foreach (lower_handles[i])
    if (log_position(lower_handles[i]) > last_lower) last_lower = log_position(lower_handles[i]);
  foreach (upper_handles[i])
    if (log_position(upper_handles[i]) < first_upper) first_upper = log_position(upper_handles[i]);
  tb_note(
      $sformatf(
      "last lower first packet at departure %0d, first upper one at %0d", last_lower, first_upper));
  if (last_lower < 0 || last_lower > first_upper)
    tb_fail($sformatf(
            "bucket 1: an upper-half flow left at departure %0d before a lower-half flow at %0d",
            first_upper,
            last_lower
            ));
  finish_test();
endtask

// The lower half of bucket 1 empties while the upper half still holds a flow
task automatic test_halves_one_empty();  /*verilator no_inline_task*/
  int unsigned filler;
  int unsigned head_flows[$];
  int unsigned lower_flows[3];
  int unsigned upper_flow;
  int unsigned upper_handle;
  int unsigned head_count;
  int unsigned lower_count;
  int unsigned lower_packets;
  int upper_position;
  halves_setup(filler);
  for (int unsigned i = 0; i < HALF_WINDOW + 4; i++) head_flows.push_back(fresh_flow());
  foreach (lower_flows[i]) lower_flows[i] = fresh_flow();
  upper_flow = fresh_flow();
  foreach (head_flows[i]) write_ok(ADDR_FLOW + 18'(4 * head_flows[i]), flow_word(1, 0, 256));
  foreach (lower_flows[i]) write_ok(ADDR_FLOW + 18'(4 * lower_flows[i]), flow_word(1, 0, 256));
  write_ok(ADDR_FLOW + 18'(4 * upper_flow), flow_word(1, 0, 256));

  for (int unsigned round = 0; round < 24; round++) begin
    // Vary the flows ahead, the lower-half flows and how the lower half empties
    head_count = (round % 4) * 4;
    lower_count = 1 + (round / 4) % 3;
    lower_packets = 1 + (round / 12);
    use_tx_credits(filler);
    u_scoreboard.keep_log = 1;
    u_scoreboard.tx_log.delete();
    for (int unsigned i = 0; i < head_count; i++)
    u_fabric.send_any(head_flows[i], 64 + $urandom % 64);
    if (round % 2 == 0) send_kept(upper_flow, 384 + $urandom % 128, upper_handle);
    for (int unsigned i = 0; i < lower_count; i++) begin
      u_fabric.send_any(lower_flows[i], 256 + $urandom % 128);

      // A second packet restamps the flow out of bucket 1
      if (lower_packets > 1) u_fabric.send_any(lower_flows[i], 512 + $urandom % 256);
    end
    if (round % 2 == 1) send_kept(upper_flow, 384 + $urandom % 128, upper_handle);
    wait_cycles(40);
    if (!both_halves(1))
      tb_fail($sformatf("cycle=%0d round %0d: bucket 1 does not use both halves", now_cycle(), round
              ));

    // The upper-half flow must still leave after the lower half empties
    drain_all();
    u_scoreboard.keep_log = 0;
    upper_position = log_position(upper_handle);
    if (upper_position < 0)
      tb_fail($sformatf("cycle=%0d round %0d: the upper-half flow never left", now_cycle(), round));
    tb_note($sformatf(
            "round %0d: %0d flows ahead, %0d lower-half flows with %0d packets, upper flow %s, %s %0d",
            round,
            head_count,
            lower_count,
            lower_packets,
            (round % 2 == 0) ? "first" : "last",
            "left at departure",
            upper_position
            ));
  end
  finish_test();
endtask

// Many flows of one class at full load, spread over more buckets than the
// window holds, with on-off arrivals, so that new heads and restamps land
// behind the window's last entry while the walker searches beyond it
task automatic test_window_insert_behind();  /*verilator no_inline_task*/
  int unsigned flow;
  int unsigned weight;
  int unsigned flows;
  int unsigned shift;
  wait_init();
  write_ok(ADDR_CTRL, 1);
  shift = shift_for(4096) + $urandom % 3;
  write_ok(ADDR_BUCKET_SHIFT, shift);
  flows = 3 * HALF_WINDOW + $urandom % 16;
  for (int unsigned i = 0; i < flows; i++) begin
    flow   = fresh_flow();
    weight = 64 + $urandom % 4033;
    write_ok(ADDR_FLOW + 18'(4 * flow), flow_word(1, 0, weight));
    u_fabric.flows.push_back(flow);
    u_fabric.shares.push_back(1 + $urandom % 8);
  end
  u_fabric.length_mode = 2;
  u_fabric.min_length = 64;
  u_fabric.max_length = 512;
  u_fabric.burst_mean = 3;
  u_fabric.load_percent = 110;
  u_mac.paced = 1;
  u_mac.stall_permille = 10;
  u_mac.max_stall = 30;
  tb_note($sformatf(
          "%0d flows in class 0, bucket shift %0d, load 110%%, short MAC stalls", flows, shift));
  run_traffic(packets);
  finish_test();
endtask

// Flows that hold one packet at a time, each in a bucket of its own, served
// every slot, so that removals clear buckets while the walker searches
task automatic test_bucket_clear_search();  /*verilator no_inline_task*/
  int unsigned flow;
  int unsigned flows;
  wait_init();
  write_ok(ADDR_CTRL, 1);
  write_ok(ADDR_BUCKET_SHIFT, shift_for(1280));
  flows = 4 * HALF_WINDOW + $urandom % 32;
  for (int unsigned i = 0; i < flows; i++) begin
    flow = fresh_flow();
    write_ok(ADDR_FLOW + 18'(4 * flow), flow_word(1, 0, 256 + $urandom % 1024));
    u_fabric.flows.push_back(flow);
    u_fabric.shares.push_back(1);
  end
  u_fabric.length_mode = 2;
  u_fabric.min_length = 64;
  u_fabric.max_length = 200;
  u_fabric.burst_mean = 1;
  u_fabric.load_percent = 90;
  u_mac.paced = 0;
  u_mac.stall_permille = 0;
  tb_note($sformatf("%0d flows in class 0, single packets, MAC always ready", flows));
  run_traffic(packets);
  finish_test();
endtask

// Offer 64-byte packets at 300 % load to a MAC that stalls often, so that the
// buffer fills and pushouts take the slots the MAC leaves
task automatic walker_overload();
  int unsigned value;
  u_fabric.length_mode = 1;
  u_fabric.fixed_length = 64;
  u_fabric.burst_mean = 1;
  u_fabric.load_percent = 300;
  u_mac.paced = 0;
  u_mac.stall_permille = 100;
  u_mac.max_stall = 20;
  if ($value$plusargs("load=%d", value)) u_fabric.load_percent = value;
  if ($value$plusargs("mac_stall=%d", value)) u_mac.stall_permille = value;
endtask

// Every class holds many flows of 64-byte packets, each packet one to six
// buckets after the one before, and the last class also holds flows of which
// many packets fit in one bucket half. The MAC stalls often, so the buffer fills
// and pushouts start, and the classes compete for the walker's one fetch and
// one search per slot.
task automatic test_walker_contention();  /*verilator no_inline_task*/
  int unsigned flow;
  int unsigned last_class;
  int unsigned spread_flows;
  int unsigned last_spread_flows;
  int unsigned half_flows;
  int unsigned shift;
  int unsigned bound;
  int unsigned unit;
  wait_init();
  write_ok(ADDR_CTRL, 1);
  last_class = NUM_CLASSES - 1;
  spread_flows = 16 + $urandom % 32;
  last_spread_flows = 4 + $urandom % 16;
  half_flows = 1 + $urandom % 4;
  shift = 12 + $urandom % 4;
  bound = $urandom % 64;
  unit = (1 << shift) / 64;

  // Give the last class a bound of 0, so that EDD takes its head first
  for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
    write_ok(ADDR_BUCKET_SHIFT + 18'(8 * c), shift);
    write_ok(ADDR_DELAY_BOUND + 18'(8 * c), (c == last_class) ? 0 : bound);
    for (int unsigned i = 0; i < ((c == last_class) ? last_spread_flows : spread_flows); i++) begin
      flow = fresh_flow();
      write_ok(ADDR_FLOW + 18'(4 * flow), flow_word(1, c, unit * (1 + $urandom % 6)));
      u_fabric.flows.push_back(flow);
      u_fabric.shares.push_back(1);
    end
  end

  // Add the flows with many packets per bucket half
  for (int unsigned i = 0; i < half_flows; i++) begin
    flow = fresh_flow();
    write_ok(ADDR_FLOW + 18'(4 * flow), flow_word(1, last_class, 1 + $urandom % 8));
    u_fabric.flows.push_back(flow);
    u_fabric.shares.push_back(4);
  end

  // Stall the MAC so that the buffer fills
  walker_overload();
  tb_note($sformatf(
          "%0d spread flows in classes 0 to %0d, %0d spread and %0d dense flows in class %0d, %s",
          spread_flows,
          last_class - 1,
          last_spread_flows,
          half_flows,
          last_class,
          $sformatf(
              "bucket shift %0d, bound %0d, load %0d%%, MAC stalls %0d per mille",
              shift,
              bound,
              u_fabric.load_percent,
              u_mac.stall_permille
          )
          ));
  run_traffic(packets);
  finish_test();
endtask

// Every class holds spread flows of 64-byte packets, each packet several
// buckets after the one before, and a few dense flows whose packets stay in
// one bucket half. Removals run in every slot at 300 % load, so the classes
// take turns at the walker's one search per slot while dense heads restamp
// into their own half.
task automatic test_walker_starved();  /*verilator no_inline_task*/
  int unsigned flow;
  int unsigned value;
  int unsigned spread_flows;
  int unsigned dense_flows;
  int unsigned step_max;
  int unsigned shift;
  int unsigned unit;
  int unsigned bound;
  int unsigned weight;
  wait_init();
  write_ok(ADDR_CTRL, 1);
  spread_flows = 12 + $urandom % 20;
  dense_flows = 1 + $urandom % 2;
  step_max = 4 + $urandom % 28;
  shift = 12 + $urandom % 4;
  if ($value$plusargs("spread=%d", value)) spread_flows = value;
  if ($value$plusargs("dense=%d", value)) dense_flows = value;
  if ($value$plusargs("step_max=%d", value)) step_max = value;
  if ($value$plusargs("shift=%d", value)) shift = value;
  unit = (1 << shift) / 64;

  // Spread and dense flows in every class
  for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
    case ($urandom % 4)
      0: bound = 0;
      1: bound = $urandom % 64;
      2: bound = 64 + $urandom % 256;
      default: bound = 1024 + $urandom % 4096;
    endcase
    write_ok(ADDR_BUCKET_SHIFT + 18'(8 * c), shift);
    write_ok(ADDR_DELAY_BOUND + 18'(8 * c), bound);
    for (int unsigned i = 0; i < spread_flows; i++) begin
      flow   = fresh_flow();
      weight = unit * (1 + $urandom % step_max);
      if (weight > weight_limit(shift)) weight = weight_limit(shift);
      write_ok(ADDR_FLOW + 18'(4 * flow), flow_word(1, c, weight));
      u_fabric.flows.push_back(flow);
      u_fabric.shares.push_back(1);
    end
    for (int unsigned i = 0; i < dense_flows; i++) begin
      flow = fresh_flow();
      write_ok(ADDR_FLOW + 18'(4 * flow), flow_word(1, c, 1 + $urandom % 8));
      u_fabric.flows.push_back(flow);
      u_fabric.shares.push_back(2);
    end
  end

  // Overload the port so that pushouts fill the slots the MAC leaves
  walker_overload();
  tb_note($sformatf(
          "%0d spread flows (steps of up to %0d buckets) and %0d dense flows per class, %s",
          spread_flows,
          step_max,
          dense_flows,
          $sformatf(
              "bucket shift %0d, load %0d%%, MAC stalls %0d per mille",
              shift,
              u_fabric.load_percent,
              u_mac.stall_permille
          )
          ));
  run_traffic(packets);
  finish_test();
endtask

// One flow alone in class 0, its packets spaced so that one is often admitted in
// the slot that sends the one before, which empties the flow and its class. The
// new stamp from V = 0 then lands in the list that the flow has just left, and
// bucket last of that list still names the flow itself.
task automatic test_own_tail_refill();  /*verilator no_inline_task*/
  int unsigned flow;
  int unsigned length;
  wait_init();
  write_ok(ADDR_CTRL, 1);
  write_ok(ADDR_BUCKET_SHIFT, 14);
  flow = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * flow), flow_word(1, 0, 256));
  u_mac.paced = 0;
  u_mac.hold  = 0;

  // Vary the spacing around one packet every two slots and the half of each stamp
  for (int unsigned round = 0; round < 600; round++) begin
    length = (round % 5 == 4) ? 100 + $urandom % 28 : 64 + $urandom % 32;
    u_fabric.send_any(flow, length);
    repeat (1 + (round / 25) % 4) @(posedge clk);
  end
  tb_note($sformatf(
          "cycle %0d: %0d admissions of the flow in the slot that emptied its class",
          now_cycle(),
          u_scoreboard.model.stat_restart_admit
          ));
  if (u_scoreboard.model.stat_restart_admit == 0)
    tb_fail("no admission met the departure that emptied its flow");
  finish_test();
endtask

task automatic run_calendar_test(string name);
  case (name)
    "halves_drain": test_halves_drain();
    "halves_one_empty": test_halves_one_empty();
    "window_insert_behind": test_window_insert_behind();
    "bucket_clear_search": test_bucket_clear_search();
    "walker_contention": test_walker_contention();
    "walker_starved": test_walker_starved();
    "own_tail_refill": test_own_tail_refill();
    default: run_zone_test(name);
  endcase
endtask

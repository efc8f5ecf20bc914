// Departure unit cases

// Insert before the frontier's end of a full window, at every position
task automatic case_frontier_full();
  start_case("frontier_full");
  for (int unsigned position = 0; position <= WINDOW_DEPTH + 1; position++) begin
    $display("case %s: insert at position %0d of 12 flows", case_name, position);
    block_credits();
    for (int unsigned flow = 1; flow <= 12; flow ++) send(flow, 10 * flow);
    wait_sent();
    wait_slots(12);
    send(100 + position, 10 * position + 5);
    wait_sent();
    wait_slots(3);
    drain();
  end
  expect_reach("inserts before the end of a full window", model.full_window_inserts, WINDOW_DEPTH);
  end_case();
endtask

// Append behind a bucket tail that the window holds
task automatic case_frontier_tail();
  start_case("frontier_tail");

  $display("case %s: tail in the middle of the window", case_name);
  block_credits();
  for (int unsigned flow = 1; flow <= 3; flow ++) send(flow, 10 * flow);
  wait_sent();
  wait_slots(6);
  send(10, 20);
  wait_sent();
  drain();

  $display("case %s: tail is the only entry", case_name);
  block_credits();
  send(1, 10);
  wait_sent();
  wait_slots(6);
  send(11, 10);
  wait_sent();
  drain();

  $display("case %s: tail is the last entry of a full window", case_name);
  block_credits();
  for (int unsigned flow = 1; flow <= 10; flow ++) send(flow, 10 * flow);
  wait_sent();
  wait_slots(12);
  send(12, 80);
  wait_sent();
  drain();

  $display("case %s: tail of a bucket holding three flows", case_name);
  block_credits();
  for (int unsigned flow = 1; flow <= 3; flow ++) send(flow, 10);
  wait_sent();
  wait_slots(6);
  send(13, 10);
  send(14, 10);
  wait_sent();
  drain();

  $display("case %s: tail link kept after the appended flow falls out", case_name);
  block_credits();
  for (int unsigned flow = 1; flow <= 10; flow ++) send(flow, 10 * flow);
  wait_sent();
  wait_slots(12);
  send(15, 20);
  for (int unsigned flow = 16; flow <= 22; flow ++) send(flow, 15);
  wait_sent();
  wait_slots(6);
  drain();

  $display("case %s: appends while one flow leaves per slot", case_name);
  for (int unsigned flow = 1; flow <= 6; flow ++) begin
    send(flow, 10 * flow);
    for (int n = 0; n < 6; n++) send(flow, 60);
  end
  wait_sent();
  for (int n = 0; n < 24; n++) begin
    send(20 + n, 10 * (n % 6 + 1));
    wait_slots(1);
  end
  drain();

  expect_reach("appends behind a held bucket tail", model.held_tail_inserts, 6);
  end_case();
endtask

// Inserts just behind the window, where the walker's fetch is in flight
task automatic case_frontier_flight();
  start_case("frontier_flight");
  block_credits();
  for (int n = 0; n < 12; n++) begin
    for (int unsigned flow = 1; flow <= 24; flow ++) send(flow, (n == 0) ? 10 * flow : 240);
  end
  wait_sent();
  wait_slots(8);
  $display("case %s: new flows landing around the frontier's end, one removal per slot", case_name);
  mac_mode      = MAC_READY;
  gen_first     = 200;
  gen_count     = 200;
  gen_min_steps = 40;
  gen_max_steps = 100;
  gen_due_span  = 0;
  gen_percent   = 35;
  for (int unsigned flow = gen_first; flow < gen_first + gen_count; flow ++)
    flow_class_cfg[flow] = 0;
  gen_mode = GEN_NEW_FLOW;
  measure_rate = 1'b1;
  wait_slots(250);
  measure_rate = 1'b0;
  drain();
  expect_full_rate();
  expect_reach("inserts at the frontier's end", model.frontier_inserts, 10);
  expect_reach("inserts before the end of a full window", model.full_window_inserts, 5);
  end_case();
endtask

// Inserts into an empty class
task automatic case_frontier_empty();
  start_case("frontier_empty");

  $display("case %s: lone packet into an idle unit", case_name);
  send(1, 10);
  drain();

  $display("case %s: lone packet into an empty class beside a busy one", case_name);
  flow_class_cfg[2] = 2;
  for (int n = 0; n < 20; n++) send(3, 8);
  wait_slots(6);
  send(2, 10);
  drain();

  $display("case %s: second flow at gaps of 0 to 7 slots behind the first", case_name);
  for (int unsigned gap = 0; gap < 8; gap++) begin
    send(4, 10);
    wait_sent();
    wait_slots(gap);
    send(5, 4);
    drain();
  end

  $display("case %s: refill right after the class empties", case_name);
  for (int unsigned gap = 0; gap < 4; gap++) begin
    send(6, 20);
    send(6, 20);
    wait_sent();
    wait_slots(gap);
    send(6, 30);
    drain();
  end

  expect_reach("inserts into an empty class", model.empty_class_inserts, 12);
  end_case();
endtask

// One flow per bucket over more buckets than the window holds
task automatic case_masked_search();
  start_case("masked_search");
  block_credits();
  for (int n = 0; n < 3; n++) begin
    for (int unsigned flow = 1; flow <= 40; flow ++) send(flow, (n == 0) ? 3 + 7 * flow : 280);
  end
  wait_sent();
  wait_slots(10);
  measure_rate = 1'b1;
  drain();
  measure_rate = 1'b0;
  expect_full_rate();
  end_case();
endtask

// A lone flow at one removal per slot
task automatic case_lone_flow();
  start_case("lone_flow");

  $display("case %s: 150 packets of 64 bytes queued behind a held MAC", case_name);
  block_credits();
  for (int n = 0; n < 150; n++) send(1, 4);
  wait_sent();
  wait_slots(4);
  measure_rate = 1'b1;
  drain();
  measure_rate = 1'b0;
  expect_full_rate();

  $display("case %s: one packet admitted and one removed in every slot", case_name);
  window_removals = 0;
  gen_first = 2;
  gen_min_steps = 4;
  gen_mode = GEN_LONE;
  wait_slots(10);
  measure_rate = 1'b1;
  wait_slots(200);
  measure_rate = 1'b0;
  drain();
  expect_full_rate();

  $display("case %s: departures and pushouts sharing the slots", case_name);
  window_removals = 0;
  block_credits();
  for (int n = 0; n < 120; n++) send(3, 4);
  wait_sent();
  wait_slots(4);
  mac_mode    = MAC_RANDOM;
  mac_percent = 40;
  push_mode   = PUSH_CLASS;
  push_class  = 0;
  push_count  = 1000;
  measure_rate = 1'b1;
  while (model.class_packets[0] != 0) @(negedge clk);
  measure_rate = 1'b0;
  push_mode = PUSH_NONE;
  drain();
  expect_full_rate();
  expect_reach("pushouts", case_pushouts, 20);
  end_case();
endtask

// A removal in every slot with a restamp and a new flow's insert
task automatic case_restamp_insert();
  start_case("restamp_insert");
  block_credits();
  for (int n = 0; n < 21; n++) begin
    for (int unsigned flow = 1; flow <= 32; flow ++)
    send(flow, (n == 0) ? 5 * ((flow + 1) / 2) : 80);
  end
  wait_sent();
  wait_slots(6);

  $display("case %s: new flows of another class in every slot", case_name);
  for (int unsigned flow = 300; flow < 500; flow ++) flow_class_cfg[flow] = 1;
  mac_mode      = MAC_READY;
  gen_first     = 300;
  gen_count     = 200;
  gen_min_steps = 4;
  gen_max_steps = 20;
  gen_due_span  = 0;
  gen_percent   = 100;
  gen_mode      = GEN_NEW_FLOW;
  measure_rate  = 1'b1;
  wait_slots(150);
  measure_rate = 1'b0;
  gen_mode = GEN_SCRIPT;
  drain();
  expect_full_rate();

  $display("case %s: new flows of the same class in every slot", case_name);
  block_credits();
  for (int n = 0; n < 16; n++) begin
    for (int unsigned flow = 1; flow <= 32; flow ++)
    send(flow, (n == 0) ? 5 * ((flow + 1) / 2) : 80);
  end
  wait_sent();
  wait_slots(6);
  for (int unsigned flow = 300; flow < 500; flow ++) flow_class_cfg[flow] = 0;
  window_removals = 0;
  mac_mode        = MAC_READY;
  gen_min_steps   = 120;
  gen_max_steps   = 576;
  gen_mode        = GEN_NEW_FLOW;
  measure_rate    = 1'b1;
  wait_slots(150);
  measure_rate = 1'b0;
  drain();
  expect_full_rate();
  expect_reach("slots with a restamp and a new insert", model.restamp_insert_slots, 200);
  end_case();
endtask

// Due times across the 2^32 wrap
task automatic case_edd_wrap();
  int unsigned classes = NUM_CLASSES - 1;
  start_case("edd_wrap");

  $display("case %s: heads queued across the wrap, then released", case_name);
  for (int unsigned c = 0; c < classes; c++) flow_class_cfg[10+c] = c;
  block_credits();
  jump_value   = 32'hFFFF_FF40;
  jump_pending = 1'b1;
  @(negedge clk);
  for (int n = 0; n < 4; n++) begin
    for (int unsigned c = 0; c < classes; c++) begin
      send(10 + c, 4 + c, random_range(0, 400) - 150);
    end
  end
  send(10, 4, 100);
  send(11, 4, 100);
  wait_sent();
  wait_slots(4);
  mac_mode    = MAC_RANDOM;
  mac_percent = 50;
  drain();

  $display("case %s: random traffic while the counter wraps", case_name);
  jump_value   = 32'hFFFF_F800;
  jump_pending = 1'b1;
  for (int unsigned flow = 40; flow < 72; flow ++) flow_class_cfg[flow] = flow % classes;
  gen_first     = 40;
  gen_count     = 32;
  gen_min_steps = 4;
  gen_max_steps = 40;
  gen_due_span  = 600;
  gen_percent   = 90;
  mac_percent   = 45;
  gen_mode      = GEN_RANDOM;
  wait_slots(1500);
  drain();
  end_case();
endtask

// Keys clamped at -2^30 and 2^30 - 1, ties to the lowest class
task automatic case_edd_clamp();
  int unsigned classes = NUM_CLASSES - 1;
  int unsigned offsets[7] = '{
      32'h4000_03E8,
      32'h4000_01F4,
      32'h7FFF_FFF6,
      32'hBFFF_FE0C,
      32'hBFFF_FC18,
      32'h8000_000A,
      32'h3FFF_FEC0
  };
  start_case("edd_clamp");
  for (int unsigned c = 0; c < classes; c++) flow_class_cfg[10+c] = c;
  for (int round = 0; round < 2; round++) begin
    $display("case %s: heads at and beyond both clamps, round %0d", case_name, round);
    block_credits();
    for (int n = 0; n < 2; n++) begin
      for (int unsigned c = 0; c < classes; c++) begin
        send(10 + c, 4, offsets[(c+round*3)%7]);
      end
    end
    wait_sent();
    wait_slots(4);
    mac_mode    = MAC_RANDOM;
    mac_percent = 30;
    drain();
  end
  end_case();
endtask

// Heads left waiting past the clamp and past 2^31
task automatic case_edd_overdue();
  int unsigned classes = NUM_CLASSES - 1;
  start_case("edd_overdue");
  for (int unsigned c = 0; c < classes; c++) flow_class_cfg[10+c] = c;

  $display("case %s: every head waits 2^30 + 5000 cycles", case_name);
  block_credits();
  for (int unsigned c = 0; c < classes; c++) begin
    send(10 + c, 4, 100 - 20 * c);
    send(10 + c, 4, 200 - 20 * c);
  end
  wait_sent();
  wait_slots(4);
  jump_value   = due_counter + 32'h4000_1388;
  jump_pending = 1'b1;
  wait_slots(2);
  mac_mode    = MAC_RANDOM;
  mac_percent = 30;
  drain();

  $display("case %s: heads more than 2^31 overdue against a fresh head", case_name);
  block_credits();
  for (int unsigned c = 0; c + 1 < classes; c++) send(10 + c, 4, 10 + 10 * c);
  wait_sent();
  wait_slots(4);
  jump_value   = due_counter + 32'h8000_03E8;
  jump_pending = 1'b1;
  wait_slots(2);
  send(10 + classes - 1, 4, 20);
  wait_sent();
  wait_slots(4);
  mac_mode    = MAC_RANDOM;
  mac_percent = 30;
  drain();
  end_case();
endtask

// A finish time in the other zone while the current zone holds entries
task automatic case_zone_other();
  start_case("zone_other");
  block_credits();
  for (int n = 0; n < 3; n++) send(1, 576);
  send(2, 400);
  send(3, 500);
  wait_sent();
  wait_slots(4);

  $display("case %s: pushouts move the virtual time to bucket 500", case_name);
  push_mode  = PUSH_CLASS;
  push_class = 0;
  push_count = 2;
  while (push_count != 0) @(negedge clk);
  push_mode = PUSH_NONE;

  $display("case %s: two flows stamped into the other zone", case_name);
  send(4, 576);
  send(5, 560);
  send(5, 576);
  wait_sent();
  wait_slots(4);
  drain();
  expect_reach("inserts into the other zone", model.other_zone_inserts, 2);
  expect_reach("zone flips", model.zone_flips, 1);
  end_case();
endtask

// Zone flips by departure and pushout under random traffic
task automatic case_zone_flip();
  start_case("zone_flip");
  set_shift(0, 12);
  for (int unsigned flow = 1; flow <= 16; flow ++) flow_class_cfg[flow] = 0;
  gen_first     = 1;
  gen_count     = 16;
  gen_min_steps = 200;
  gen_max_steps = 576;
  gen_due_span  = 0;
  gen_percent   = 70;
  mac_mode      = MAC_RANDOM;
  mac_percent   = 30;
  push_mode     = PUSH_RANDOM;
  push_percent  = 50;
  gen_mode      = GEN_RANDOM;
  wait_slots(1500);
  push_mode = PUSH_NONE;
  drain();
  expect_reach("zone flips", model.zone_flips, 4);
  expect_reach("inserts into the other zone", model.other_zone_inserts, 4);
  end_case();
endtask

// Class restart after the current zone moved, and the previous finish rule
task automatic case_class_restart();
  start_case("class_restart");

  $display("case %s: the class ends in zone 1 and restarts", case_name);
  for (int n = 0; n < 3; n++) send(1, 576);
  drain();
  $display("case %s: new flows cross into zone 1 after the restart", case_name);
  block_credits();
  send(2, 500);
  send(2, 500);
  send(1, 576);
  send(1, 576);
  wait_sent();
  drain();

  $display("case %s: a second flow at gaps of 0 to 5 slots behind a lone packet", case_name);
  for (int unsigned gap = 0; gap < 6; gap++) begin
    send(3, 300);
    wait_sent();
    wait_slots(gap);
    send(4, 200);
    drain();
  end

  $display("case %s: a flow refills within one bucket of the virtual time", case_name);
  block_credits();
  send_length(6, 640 / WEIGHT_SCALE + 1);
  send_length(7, 640 / WEIGHT_SCALE);
  send_length(8, 912 / WEIGHT_SCALE);
  wait_sent();
  wait_slots(4);
  push_mode  = PUSH_CLASS;
  push_class = 0;
  push_count = 2;
  while (push_count != 0) @(negedge clk);
  push_mode = PUSH_NONE;
  send_length(6, 272 / WEIGHT_SCALE - 1);
  wait_sent();
  drain();

  expect_reach("class restarts", model.restarts, 10);
  expect_reach("zone flips", model.zone_flips, 2);
  expect_reach("stamps from the previous finish", model.previous_finish_stamps, 1);
  end_case();
endtask

// Both halves of a bucket, the upper half filled first
task automatic case_bucket_halves();
  int unsigned upper_length = (16 * 120 + 8) / WEIGHT_SCALE;
  int unsigned lower_length = 16 * 120 / WEIGHT_SCALE;
  start_case("bucket_halves");
  allow_half = 1'b1;

  $display("case %s: both halves of a bucket behind a full window", case_name);
  block_credits();
  for (int unsigned flow = 1; flow <= 10; flow ++) send(flow, 10 * flow);
  send_length(11, upper_length);
  send_length(12, upper_length);
  send_length(13, lower_length);
  send_length(14, lower_length);
  wait_sent();
  wait_slots(12);
  drain();

  $display("case %s: halves of one bucket in the window, one removal per slot", case_name);
  block_credits();
  send_length(11, upper_length);
  send_length(13, lower_length);
  send_length(12, upper_length);
  send_length(14, lower_length);
  wait_sent();
  wait_slots(8);
  measure_rate = 1'b1;
  drain();
  measure_rate = 1'b0;
  expect_full_rate();

  $display("case %s: random lengths of 64 to 207 bytes, so that flows share buckets and halves",
           case_name);
  for (int unsigned flow = 1; flow <= 24; flow ++) flow_class_cfg[flow] = flow % 2;
  gen_first      = 1;
  gen_count      = 24;
  gen_min_steps  = 4;
  gen_max_steps  = 12;
  gen_due_span   = 500;
  gen_percent    = 80;
  gen_any_length = 1'b1;
  mac_mode       = MAC_RANDOM;
  mac_percent    = 35;
  push_mode      = PUSH_RANDOM;
  push_percent   = 40;
  gen_mode       = GEN_RANDOM;
  wait_slots(2500);
  push_mode = PUSH_NONE;
  drain();
  expect_reach("choices that the half order decides", model.half_choices, 10);
  end_case();
endtask

// Second inserts of a slot that land in the bucket half that the walker lists next
task automatic case_lister_half();
  start_case("lister_half");

  $display("case %s: a departure restamps into the lister's half", case_name);
  block_credits();
  for (int unsigned flow = 1; flow <= 12; flow ++) send(flow, 10 * flow);
  send(1, 80);
  wait_sent();
  wait_slots(12);
  drain();

  $display("case %s: a departure restamps behind two flows of the lister's half", case_name);
  block_credits();
  for (int unsigned flow = 1; flow <= 12; flow ++) send(flow, (flow == 10) ? 90 : 10 * flow);
  send(1, 80);
  send(2, 70);
  wait_sent();
  wait_slots(12);
  drain();

  $display("case %s: a pushout restamps into the lister's half", case_name);
  block_credits();
  for (int unsigned flow = 1; flow <= 12; flow ++) send(flow, 10 * flow);
  send(1, 80);
  wait_sent();
  wait_slots(12);
  push_class = 0;
  push_count = 1;
  push_mode  = PUSH_CLASS;
  wait_slots(4);
  push_mode = PUSH_NONE;
  drain();

  // Flow 1 is pushed out behind new flow 30 in the bucket of flow 8, so that its late restamp
  // becomes the lister. New flow 31 goes before it, and the restamp of flow 2 behind it.
  $display("case %s: stamps before and a restamp behind a late restamp that is the lister",
           case_name);
  block_credits();
  for (int unsigned flow = 1; flow <= 12; flow ++) send(flow, 10 * flow);
  send(1, 70);
  send(2, 60);
  wait_sent();
  wait_slots(12);
  send(30, 80);
  @(negedge clk);
  @(negedge clk);
  send(31, 80);
  push_class = 0;
  push_count = 2;
  push_mode  = PUSH_CLASS;
  wait_slots(6);
  push_mode = PUSH_NONE;
  drain();

  // The same with flow 31 sent one slot after the pushouts start. A pushout in a slot that
  // makes a flow of its class backlogged holds the class for one slot, and with this order the
  // restamp of flow 2 still lands right behind the late restamp of flow 1.
  $display("case %s: a restamp behind a late restamp that is the lister, pushouts first",
           case_name);
  block_credits();
  for (int unsigned flow = 1; flow <= 12; flow ++) send(flow, 10 * flow);
  send(1, 70);
  send(2, 60);
  wait_sent();
  wait_slots(12);
  send(30, 80);
  @(negedge clk);
  @(negedge clk);
  push_class = 0;
  push_count = 2;
  push_mode  = PUSH_CLASS;
  @(negedge clk);
  @(negedge clk);
  send(31, 80);
  wait_slots(6);
  push_mode = PUSH_NONE;
  drain();

  expect_reach("second inserts into the lister's half", lister_half_inserts, 4);
  expect_reach("second inserts behind a late lister", late_lister_half_inserts, 1);
  expect_reach("stamps before a late lister", late_lister_stamps, 1);
  end_case();
endtask

// Stamps that the virtual time passes before their flows are visible
task automatic case_raise();
  int unsigned bucket_100 = 1600 / WEIGHT_SCALE;
  int unsigned quarter = 4 / WEIGHT_SCALE;
  start_case("raise");

  // Flow 1 is pushed out in the slot that stamps flow 3, the slot after the stamp of flow 2
  $display("case %s: a far head pushed out past two flows stamped behind it", case_name);
  block_credits();
  push_class = 0;
  push_count = 1;
  push_mode  = PUSH_CLASS;
  send(1, 576);
  send(2, 4);
  send(3, 4);
  wait_sent();
  wait_slots(4);
  push_mode = PUSH_NONE;
  drain();
  expect_reach("raised stamps", model.raises, 2);
  expect_reach("raises by the removal of the next slot", model.raises_by_next_removal, 1);

  // Flow 6 is raised into bucket 100, where flow 5 waits and flow 4 restamps, the pushout
  // falling into its own slot or the next one
  for (int unsigned gap = 0; gap < 4; gap++) begin
    $display("case %s: a flow raised into a list that holds flows, pushout %0d slots later",
             case_name, gap);
    block_credits();
    send_length(4, bucket_100);
    send_length(4, quarter);
    send_length(5, bucket_100 + quarter);
    wait_sent();
    wait_slots(4);
    send(6, 1);
    wait_slots(gap);
    push_class = 0;
    push_count = 1;
    push_mode  = PUSH_CLASS;
    wait_slots(4);
    push_mode = PUSH_NONE;
    drain();
  end
  expect_reach("raises behind a flow of the list", model.raises_behind_flow, 2);
  expect_reach("raises ahead of a flow of the list", model.raises_ahead_of_flow, 2);

  // Flow 7 departs far ahead of flow 8 as the MAC is released around the stamp of flow 8
  for (int unsigned gap = 0; gap < 6; gap++) begin
    $display("case %s: a far head departs around a new stamp, %0d slots after the release",
             case_name, gap);
    block_credits();
    send(7, 576);
    send(7, 8);
    send(9, 300);
    wait_sent();
    wait_slots(4);
    mac_mode = MAC_READY;
    wait_slots(gap);
    send(8, 2);
    drain();
  end
  expect_reach("raises by a departure", model.raises_by_departure, 1);

  $display("case %s: new flows of random lengths with stalls and pushouts", case_name);
  gen_first     = 10;
  gen_count     = 12;
  gen_min_steps = 4;
  gen_max_steps = 576;
  gen_due_span  = 0;
  gen_percent   = 60;
  mac_mode      = MAC_RANDOM;
  mac_percent   = 30;
  push_mode     = PUSH_RANDOM;
  push_percent  = 30;
  gen_mode      = GEN_NEW_FLOW;
  wait_slots(3000);
  push_mode = PUSH_NONE;
  drain();
  expect_reach("raised stamps", model.raises, 100);
  expect_reach("raises by the removal of the next slot", model.raises_by_next_removal, 20);
  end_case();
endtask

// Random traffic over every class with stalls and pushouts
task automatic case_random();
  start_case("random");
  for (int unsigned c = 0; c < NUM_CLASSES; c++) set_shift(c, random_range(4, 16));
  for (int unsigned flow = 1; flow <= 96; flow ++) flow_class_cfg[flow] = flow % NUM_CLASSES;
  gen_first     = 1;
  gen_count     = 96;
  gen_min_steps = 4;
  gen_max_steps = 576;
  gen_due_span  = 3000;
  gen_percent   = 85;
  mac_mode      = MAC_RANDOM;
  mac_percent   = 30;
  push_mode     = PUSH_RANDOM;
  push_percent  = 40;
  gen_mode      = GEN_RANDOM;
  wait_slots(4000);
  push_mode = PUSH_NONE;
  drain();
  end_case();
endtask

// Run one case by name, or every case
task automatic run_cases(string name);
  bit all = (name == "all");
  bit known = 1'b0;
  if (all || name == "frontier_full") begin
    case_frontier_full();
    known = 1'b1;
  end
  if (all || name == "frontier_tail") begin
    case_frontier_tail();
    known = 1'b1;
  end
  if (all || name == "frontier_flight") begin
    case_frontier_flight();
    known = 1'b1;
  end
  if (all || name == "frontier_empty") begin
    case_frontier_empty();
    known = 1'b1;
  end
  if (all || name == "masked_search") begin
    case_masked_search();
    known = 1'b1;
  end
  if (all || name == "lone_flow") begin
    case_lone_flow();
    known = 1'b1;
  end
  if (all || name == "restamp_insert") begin
    case_restamp_insert();
    known = 1'b1;
  end
  if (all || name == "edd_wrap") begin
    case_edd_wrap();
    known = 1'b1;
  end
  if (all || name == "edd_clamp") begin
    case_edd_clamp();
    known = 1'b1;
  end
  if (all || name == "edd_overdue") begin
    case_edd_overdue();
    known = 1'b1;
  end
  if (all || name == "zone_other") begin
    case_zone_other();
    known = 1'b1;
  end
  if (all || name == "zone_flip") begin
    case_zone_flip();
    known = 1'b1;
  end
  if (all || name == "class_restart") begin
    case_class_restart();
    known = 1'b1;
  end
  if (all || name == "bucket_halves") begin
    case_bucket_halves();
    known = 1'b1;
  end
  if (all || name == "lister_half") begin
    case_lister_half();
    known = 1'b1;
  end
  if (all || name == "raise") begin
    case_raise();
    known = 1'b1;
  end
  if (all || name == "random") begin
    case_random();
    known = 1'b1;
  end
  if (!known) begin
    case_name = name;
    report("case name", "a known case", name);
  end
endtask

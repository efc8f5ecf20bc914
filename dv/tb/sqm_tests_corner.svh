// Slushy-QM corner-case tests

int unsigned corner_full_mark = NUM_CELLS - 72;

// Removals seen by the slot monitor
bit corner_watch = 0;
int unsigned corner_seen_tx = 0;
int unsigned corner_seen_disc = 0;
longint corner_last_slot = -10;
int unsigned corner_last_kind = 0;
int unsigned corner_last_class = 0;
int unsigned corner_depart_then_push = 0;
int unsigned corner_push_then_depart = 0;

function automatic int unsigned tx_credits_free();
  return TX_DEPTH - u_scoreboard.model.tx_decided + u_scoreboard.model.tx_returned;
endfunction

function automatic int unsigned disc_credits_free();
  return DISC_DEPTH - u_scoreboard.model.disc_decided + u_scoreboard.model.disc_returned;
endfunction

// Let exactly one transmit transfer through a held MAC
task automatic transmit_one();
  int unsigned count_before;
  longint start;
  count_before = u_scoreboard.tx_count;
  start = now_cycle();
  while (u_scoreboard.tx_count == count_before) begin
    @(negedge clk);
    u_mac.hold = 0;
    @(negedge clk);
    u_mac.hold = 1;
    @(negedge clk);
    if (now_cycle() - start > 2000)
      tb_fail($sformatf("cycle=%0d no transmit entry offered to a single ready pulse", now_cycle()
              ));
  end
endtask

// Let exactly one discard transfer through a held buffer manager
task automatic discard_one();
  int unsigned count_before;
  longint start;
  count_before = u_scoreboard.disc_count;
  start = now_cycle();
  while (u_scoreboard.disc_count == count_before) begin
    @(negedge clk);
    u_bufmgr.hold = 0;
    @(negedge clk);
    u_bufmgr.hold = 1;
    @(negedge clk);
    if (now_cycle() - start > 2000)
      tb_fail($sformatf("cycle=%0d no discard entry offered to a single ready pulse", now_cycle()));
  end
endtask

// Allow one more removal through a held MAC, within a bounded number of steps
task automatic step_departure(inout int unsigned steps, input string what);
  if (steps == 200) tb_fail($sformatf("cycle=%0d %s never reached", now_cycle(), what));
  transmit_one();
  wait_cycles(12);
  steps++;
endtask

// Hold the MAC and fill every transmit credit with packets of a spare flow
task automatic use_tx_credits(int unsigned flow);
  u_mac.paced = 0;
  u_mac.stall_permille = 0;
  u_mac.hold = 1;
  while (tx_credits_free() != 0) begin
    u_fabric.send_any(flow, 64);
    wait_cycles(20);
  end
endtask

// Release the MAC and wait until the block holds nothing
task automatic drain_all();
  longint start;
  u_mac.hold = 0;
  u_bufmgr.hold = 0;
  start = now_cycle();
  while (block_busy()) begin
    @(posedge clk);
    if (now_cycle() - start > 200000) tb_fail($sformatf("cycle=%0d drain timed out", now_cycle()));
  end
  wait_cycles(20);
endtask

function automatic string handle_list(int unsigned handles[$]);
  string text;
  text = "";
  foreach (handles[i]) text = {text, $sformatf(" %05h", handles[i])};
  return text;
endfunction

// Record departures and pushouts of one class in consecutive slots
always @(negedge clk) begin
  if (!rst_n) begin
    corner_seen_tx   = 0;
    corner_seen_disc = 0;
  end else begin
    if (corner_watch && u_scoreboard.model.tx_decided != corner_seen_tx) begin
      if (corner_last_kind == 2 &&
          corner_last_slot + 1 == longint'(u_scoreboard.model.tx_expected[$].slot) &&
          corner_last_class == u_scoreboard.model.tx_expected[$].class_id)
        corner_push_then_depart++;
      corner_last_kind  = 1;
      corner_last_slot  = longint'(u_scoreboard.model.tx_expected[$].slot);
      corner_last_class = u_scoreboard.model.tx_expected[$].class_id;
    end
    if (corner_watch && u_scoreboard.model.disc_decided != corner_seen_disc &&
        u_scoreboard.model.disc_expected[$].reason <= 3'(REASON_PUSHOUT_THRESHOLD)) begin
      if (corner_last_kind == 1 &&
          corner_last_slot + 1 == longint'(u_scoreboard.model.disc_expected[$].slot) &&
          corner_last_class == u_scoreboard.model.disc_expected[$].class_id)
        corner_depart_then_push++;
      corner_last_kind  = 2;
      corner_last_slot  = longint'(u_scoreboard.model.disc_expected[$].slot);
      corner_last_class = u_scoreboard.model.disc_expected[$].class_id;
    end
    corner_seen_tx   = u_scoreboard.model.tx_decided;
    corner_seen_disc = u_scoreboard.model.disc_decided;
  end
end

// A flow that emptied its class 4095 times starts level with a fresh flow
task automatic test_restart_prev_finish();  /*verilator no_inline_task*/
  int unsigned flow_a;
  int unsigned flow_b;
  int unsigned flow_filler;
  int unsigned start_epoch;
  int unsigned expected[$];
  int unsigned seen[$];
  wait_init();
  write_ok(ADDR_CTRL, 1);
  write_ok(ADDR_BUCKET_SHIFT, 18);
  flow_a = fresh_flow();
  flow_b = fresh_flow();
  flow_filler = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * flow_a), flow_word(1, 0, 1));
  write_ok(ADDR_FLOW + 18'(4 * flow_b), flow_word(1, 0, 1));
  write_ok(ADDR_FLOW + 18'(4 * flow_filler), flow_word(1, 1, 256));
  u_mac.paced = 0;
  u_mac.hold  = 0;

  // Empty the class with every packet of A
  // A packet leaves two slots after its admission at the earliest, so each
  // send is followed by a gap that lets it leave before the next is admitted.
  start_epoch = u_scoreboard.model.epoch[0];
  for (int unsigned i = 0; i < 4095; i++) begin
    u_fabric.send_any(flow_a, 64);
    wait_cycles(6);
    if (i % 1024 == 0) tb_note($sformatf("cycle %0d: %0d isolated packets of A", now_cycle(), i));
  end
  wait_cycles(40);
  if (u_scoreboard.model.epoch[0] != ((start_epoch + 4095) & 16'hFFFF) ||
      !u_scoreboard.model.prev_valid[flow_a] ||
      u_scoreboard.model.prev_epoch[flow_a] == u_scoreboard.model.epoch[0])
    tb_fail($sformatf(
            "cycle=%0d class 0 restarted %0d times, flow A Pv %0b Ep %0d E %0d",
            now_cycle(),
            (u_scoreboard.model.epoch[0] - start_epoch) & 16'hFFFF,
            u_scoreboard.model.prev_valid[flow_a],
            u_scoreboard.model.prev_epoch[flow_a],
            u_scoreboard.model.epoch[0]
            ));
  tb_note($sformatf(
          "cycle %0d: A carries finish %0d from epoch %0d into epoch %0d",
          now_cycle(),
          u_scoreboard.model.prev_finish[flow_a],
          u_scoreboard.model.prev_epoch[flow_a],
          u_scoreboard.model.epoch[0]
          ));

  // Backlog A and B together behind a held MAC
  use_tx_credits(flow_filler);
  u_scoreboard.keep_log = 1;
  u_scoreboard.tx_log.delete();
  for (int unsigned i = 0; i < 8; i++) begin
    u_fabric.send(flow_a, 64, 32'hA0000 + i);
    u_fabric.send(flow_b, 64, 32'hB0000 + i);
    expected.push_back(32'hA0000 + i);
    expected.push_back(32'hB0000 + i);
  end
  wait_cycles(40);
  u_mac.hold = 0;
  while (u_scoreboard.tx_log.size() < 24) @(posedge clk);
  seen = u_scoreboard.tx_log[8:23];
  tb_note({"order after the restart:", handle_list(seen)});
  if (seen != expected) tb_fail({"A and B do not alternate:", handle_list(seen)});
  u_scoreboard.keep_log = 0;
  finish_test();
endtask

// An idle flow moves class, refills within one bucket, is disabled and enabled again
task automatic test_class_move();  /*verilator no_inline_task*/
  int unsigned flow_x;
  int unsigned flow_y;
  int unsigned flow_z;
  int unsigned flow_filler;
  int unsigned steps;
  longint distance;
  wait_init();
  write_ok(ADDR_CTRL, 1);
  write_ok(ADDR_BUCKET_SHIFT + 0, 14);
  write_ok(ADDR_BUCKET_SHIFT + 16, 14);
  flow_x = fresh_flow();
  flow_y = fresh_flow();
  flow_z = fresh_flow();
  flow_filler = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * flow_x), flow_word(1, 0, 1300));
  write_ok(ADDR_FLOW + 18'(4 * flow_y), flow_word(1, 0, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_z), flow_word(1, 2, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_filler), flow_word(1, 1, 256));
  use_tx_credits(flow_filler);

  // Load class 0 with Y and X, class 2 with Z
  for (int unsigned i = 0; i < 8; i++) u_fabric.send_any(flow_y, 64);
  u_fabric.send_any(flow_x, 64);
  for (int unsigned i = 0; i < 24; i++) u_fabric.send_any(flow_z, 64);
  wait_cycles(40);

  // Serve until X has left busy class 0 and Z5 has left class 2
  steps = 0;
  while (!(u_scoreboard.model.flow_count[flow_x] == 0 && u_scoreboard.model.vtime[2] == 64'd81920))
    step_departure(steps, "X gone and V[2] = 81920");
  distance = (u_scoreboard.model.prev_finish[flow_x] - u_scoreboard.model.vtime[2]) & FIN_MASK;
  tb_note($sformatf(
          "cycle %0d: X left with finish %0d, epoch %0d, V[2] %0d, E[2] %0d",
          now_cycle(),
          u_scoreboard.model.prev_finish[flow_x],
          u_scoreboard.model.prev_epoch[flow_x],
          u_scoreboard.model.vtime[2],
          u_scoreboard.model.epoch[2]
          ));
  if (!u_scoreboard.model.prev_valid[flow_x] || distance >= 16384 ||
      u_scoreboard.model.prev_epoch[flow_x] != u_scoreboard.model.epoch[2])
    tb_fail($sformatf("cycle=%0d X does not carry a finish that class 2 would take", now_cycle()));

  // Move X to class 2 and refill it
  write_ok(ADDR_FLOW + 18'(4 * flow_x), flow_word(1, 2, 1300));
  wait_cycles(20);
  u_fabric.send(flow_x, 64, 32'hA0001);
  wait_cycles(40);

  // Serve until X has left class 2 and V[2] has stepped back within its bucket.
  // At inverse weight 1300 X finishes at 165120, in the lower half of bucket
  // 10, where it was appended before Z's restamp to 163840.
  steps = 0;
  while (!(u_scoreboard.model.flow_count[flow_x] == 0 && u_scoreboard.model.vtime[2] == 64'd163840))
    step_departure(steps, "X gone and V[2] = 163840");
  distance = (u_scoreboard.model.prev_finish[flow_x] - u_scoreboard.model.vtime[2]) & FIN_MASK;
  tb_note($sformatf(
          "cycle %0d: X finish %0d is %0d ahead of V[2]",
          now_cycle(),
          u_scoreboard.model.prev_finish[flow_x],
          distance
          ));
  if (!u_scoreboard.model.prev_valid[flow_x] || distance == 0 || distance >= 16384)
    tb_fail($sformatf("cycle=%0d X finish not within one bucket ahead of V[2]", now_cycle()));

  // Refill within one bucket width, so the previous finish is used. X lands in
  // the lower half of bucket 15 ahead of Z's restamp, so V steps back to Z.
  u_fabric.send(flow_x, 64, 32'hA0002);
  wait_cycles(40);
  steps = 0;
  while (!(u_scoreboard.model.flow_count[flow_x] == 0 && u_scoreboard.model.vtime[2] == 64'd245760))
    step_departure(steps, "X gone and V[2] = 245760");
  distance = (u_scoreboard.model.prev_finish[flow_x] - u_scoreboard.model.vtime[2]) & FIN_MASK;
  tb_note($sformatf(
          "cycle %0d: X finish %0d is %0d ahead of V[2]",
          now_cycle(),
          u_scoreboard.model.prev_finish[flow_x],
          distance
          ));
  if (!u_scoreboard.model.prev_valid[flow_x] || distance == 0 || distance >= 16384)
    tb_fail($sformatf("cycle=%0d X finish not within one bucket ahead of V[2]", now_cycle()));

  // Disable and enable X, then refill within one bucket width
  write_ok(ADDR_FLOW + 18'(4 * flow_x), flow_word(0, 2, 1300));
  wait_cycles(20);
  write_ok(ADDR_FLOW + 18'(4 * flow_x), flow_word(1, 2, 1300));
  wait_cycles(20);
  u_fabric.send(flow_x, 64, 32'hA0003);
  wait_cycles(40);
  u_mac.hold = 0;
  finish_test();
endtask

// A delay bound written while its class holds packets
task automatic test_bound_change();  /*verilator no_inline_task*/
  int unsigned flow_a;
  int unsigned flow_b;
  int unsigned flow_c;
  int unsigned flow_filler;
  int unsigned expected[$];
  int unsigned seen[$];
  wait_init();
  write_ok(ADDR_CTRL, 1);
  write_ok(ADDR_BUCKET_SHIFT + 0, 16);
  write_ok(ADDR_DELAY_BOUND + 0, 3000);
  write_ok(ADDR_DELAY_BOUND + 16, 1000);
  flow_a = fresh_flow();
  flow_b = fresh_flow();
  flow_c = fresh_flow();
  flow_filler = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * flow_a), flow_word(1, 0, 4096));
  write_ok(ADDR_FLOW + 18'(4 * flow_b), flow_word(1, 0, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_c), flow_word(1, 2, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_filler), flow_word(1, 1, 256));
  use_tx_credits(flow_filler);
  u_scoreboard.keep_log = 1;
  u_scoreboard.tx_log.delete();

  // Stored packets under the old bound
  u_fabric.send(flow_a, 64, 32'hA0000);
  u_fabric.send(flow_a, 64, 32'hA0001);
  u_fabric.send(flow_c, 64, 32'hC0000);
  u_fabric.send(flow_c, 64, 32'hC0001);
  wait_cycles(20);

  // New bound, then a packet that becomes the class head. Its due time is
  // the key of class 0, so B leaves first, then C ahead of A.
  write_ok(ADDR_DELAY_BOUND + 0, 0);
  wait_cycles(20);
  u_fabric.send(flow_b, 64, 32'hB0000);
  wait_cycles(40);
  if (u_scoreboard.model.head_flow(0) != int'(flow_b))
    tb_fail($sformatf("cycle=%0d B is not the head of class 0", now_cycle()));
  tb_note($sformatf(
          "cycle %0d: head due time of class 0 %0d, of class 2 %0d",
          now_cycle(),
          u_scoreboard.model.head_due(
              0
          ),
          u_scoreboard.model.head_due(
              2
          )
          ));
  u_mac.hold = 0;
  while (u_scoreboard.tx_log.size() < 13) @(posedge clk);
  expected = {32'hB0000, 32'hC0000, 32'hC0001, 32'hA0000, 32'hA0001};
  seen = u_scoreboard.tx_log[8:12];
  tb_note({"order:", handle_list(seen)});
  if (seen != expected) tb_fail({"order after the bound change differs:", handle_list(seen)});

  // Send C before B into empty classes, so that only the new bound puts B first
  drain_all();
  use_tx_credits(flow_filler);
  u_fabric.send(flow_c, 64, 32'hC0002);
  u_fabric.send(flow_b, 64, 32'hB0001);
  wait_cycles(40);
  u_mac.hold = 0;
  while (u_scoreboard.tx_log.size() < 23) @(posedge clk);
  expected = {32'hB0001, 32'hC0002};
  seen = u_scoreboard.tx_log[21:22];
  tb_note({"order of later packets:", handle_list(seen)});
  if (seen != expected) tb_fail({"later packets ignore the new bound:", handle_list(seen)});
  u_scoreboard.keep_log = 0;
  finish_test();
endtask

// A jumbo frame on top of occupancy just below, at and just above the edge
task automatic test_full_mark_jumbo();  /*verilator no_inline_task*/
  int unsigned flow_low;
  int unsigned flow_high;
  int unsigned flow_filler;
  int unsigned offsets[3] = '{36, 35, 37};
  int unsigned full_before;
  int unsigned expected_full;
  logic [31:0] data;
  wait_init();
  write_ok(ADDR_CTRL, 1);
  flow_low = fresh_flow();
  flow_high = fresh_flow();
  flow_filler = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * flow_low), flow_word(1, 0, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_high), flow_word(1, 1, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_filler), flow_word(1, 3, 256));
  foreach (offsets[i]) begin
    use_tx_credits(flow_filler);
    fill_to(corner_full_mark - offsets[i], flow_low, flow_high);
    wait_cycles(50);
    read_reg(ADDR_OCCUPANCY, data);
    if (u_scoreboard.model.occupancy != corner_full_mark - offsets[i])
      tb_fail($sformatf(
              "cycle=%0d fill stopped at %0d cells, wanted %0d",
              now_cycle(),
              u_scoreboard.model.occupancy,
              corner_full_mark - offsets[i]
              ));
    full_before = u_scoreboard.model.stat_full;
    u_fabric.send_any(flow_low, 9216);
    wait_cycles(60);
    read_reg(ADDR_OCCUPANCY, data);
    expected_full = (offsets[i] == 35) ? 1 : 0;
    tb_note($sformatf(
            "cycle %0d: jumbo on FULL_MARK - %0d gives occupancy %0d and %0d full discards",
            now_cycle(),
            offsets[i],
            u_scoreboard.model.occupancy,
            u_scoreboard.model.stat_full - full_before
            ));
    if (u_scoreboard.model.stat_full - full_before != expected_full)
      tb_fail($sformatf(
              "cycle=%0d jumbo on FULL_MARK - %0d: expected %0d full discards seen %0d",
              now_cycle(),
              offsets[i],
              expected_full,
              u_scoreboard.model.stat_full - full_before
              ));
    drain_all();
  end
  finish_test();
endtask

// Departures every slot carry occupancy above the mark and back
task automatic test_mark_recovers();  /*verilator no_inline_task*/
  int unsigned flow_small;
  int unsigned flow_high_a;
  int unsigned flow_high_b;
  int unsigned flow_late;
  int unsigned flow_filler;
  int unsigned over_slots;
  int unsigned over_max;
  int unsigned last_slot;
  int unsigned full_before;
  wait_init();
  write_ok(ADDR_CTRL, 1);
  write_ok(ADDR_DELAY_BOUND + 16, 100000);
  flow_small  = fresh_flow();
  flow_high_a = fresh_flow();
  flow_high_b = fresh_flow();
  flow_late   = fresh_flow();
  flow_filler = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * flow_small), flow_word(1, 0, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_high_a), flow_word(1, 1, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_high_b), flow_word(1, 1, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_late), flow_word(1, 2, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_filler), flow_word(1, 3, 256));
  use_tx_credits(flow_filler);

  // One-cell packets leave first, the buffer sits exactly at the mark
  for (int unsigned i = 0; i < 24; i++) u_fabric.send_any(flow_small, 64);
  fill_to(corner_full_mark, flow_high_a, flow_high_b);
  wait_cycles(50);
  if (u_scoreboard.model.occupancy != corner_full_mark || u_scoreboard.model.disc_decided != 0)
    tb_fail($sformatf(
            "cycle=%0d fill stopped at %0d cells", now_cycle(), u_scoreboard.model.occupancy));
  full_before = u_scoreboard.model.stat_full;

  // Release the MAC, then admit three cells per packet while one cell leaves per slot
  u_mac.hold  = 0;
  while (u_scoreboard.model.tx_decided < 12) @(posedge clk);
  over_slots = 0;
  over_max   = 0;
  last_slot  = u_scoreboard.model.slot;
  fork
    for (int unsigned i = 0; i < 30; i++) u_fabric.send_any(flow_late, 768);
    while (u_fabric.pending || u_scoreboard.model.tx_decided < 60) begin
      @(negedge clk);
      if (u_scoreboard.model.slot != last_slot) begin
        last_slot = u_scoreboard.model.slot;
        if (u_scoreboard.model.occupancy > corner_full_mark) begin
          over_slots++;
          if (u_scoreboard.model.occupancy - corner_full_mark > over_max)
            over_max = u_scoreboard.model.occupancy - corner_full_mark;
        end
      end
    end
  join
  tb_note($sformatf(
          "cycle %0d: %0d slots ended above the mark, up to %0d cells, %0d full discards",
          now_cycle(),
          over_slots,
          over_max,
          u_scoreboard.model.stat_full - full_before
          ));
  if (over_slots == 0) tb_fail("occupancy never rose above the mark while departures ran");
  finish_test();
endtask

// Full discard as a low packet enters an empty class, then departures and pushouts back to back
task automatic test_same_packet();  /*verilator no_inline_task*/
  int unsigned flow_low;
  int unsigned flow_high_a;
  int unsigned flow_high_b;
  int unsigned flow_filler;
  int unsigned turn;
  int unsigned cells;
  wait_init();
  write_ok(ADDR_CTRL, 1);
  flow_low = fresh_flow();
  flow_high_a = fresh_flow();
  flow_high_b = fresh_flow();
  flow_filler = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * flow_low), flow_word(1, 0, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_high_a), flow_word(1, 1, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_high_b), flow_word(1, 1, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_filler), flow_word(1, 3, 256));
  use_tx_credits(flow_filler);

  // Full buffer of high packets, then one low packet into the empty class 0
  fill_to(corner_full_mark, flow_high_a, flow_high_b);
  wait_cycles(50);
  if (u_scoreboard.model.occupancy != corner_full_mark || u_scoreboard.model.stat_full != 0)
    tb_fail($sformatf(
            "cycle=%0d fill stopped at %0d cells", now_cycle(), u_scoreboard.model.occupancy));
  u_fabric.send(flow_low, 64, 32'hA0000);
  wait_cycles(60);
  tb_note($sformatf(
          "cycle %0d: class 0 admitted %0d and pushed out %0d, full discards %0d, fallbacks %0d",
          now_cycle(),
          u_scoreboard.model.admitted[0],
          u_scoreboard.model.pushed_out[0],
          u_scoreboard.model.stat_full,
          u_scoreboard.model.stat_fallback
          ));
  if (u_scoreboard.model.admitted[0] != 1 || u_scoreboard.model.pushed_out[0] != 0 ||
      u_scoreboard.model.class_packets[0] != 1 || u_scoreboard.model.stat_fallback != 1)
    tb_fail($sformatf(
            "cycle=%0d the full discard did not fall back past the low packet that is not yet a head",
            now_cycle()
            ));

  // Rounds of held streams released a few cycles apart, either one first
  corner_watch = 1;
  turn = 0;
  for (int unsigned round = 0; round < 8; round++) begin
    u_bufmgr.hold = 1;
    while (disc_credits_free() != 0 || u_scoreboard.model.occupancy <= corner_full_mark + 36) begin
      if (u_scoreboard.model.occupancy < NUM_CELLS) begin
        cells = NUM_CELLS - u_scoreboard.model.occupancy;
        if (cells > 36) cells = 36;
        u_fabric.send_any((turn % 2 == 0) ? flow_high_a : flow_high_b, cells * 256 - 10);
        turn++;
      end
      wait_cycles(40);
    end
    fork
      begin
        repeat ((round < 4) ? 0 : round - 3) @(negedge clk);
        transmit_one();
      end
      begin
        repeat ((round < 4) ? round + 1 : 0) @(negedge clk);
        u_bufmgr.hold = 0;
      end
    join
    wait_cycles(60);
  end
  corner_watch = 0;
  tb_note($sformatf(
          "cycle %0d: departure then pushout on one class %0d times, pushout then departure %0d times",
          now_cycle(),
          corner_depart_then_push,
          corner_push_then_depart
          ));
  if (corner_depart_then_push == 0 || corner_push_then_depart == 0)
    tb_fail("departure and pushout never met on one class in consecutive slots");
  finish_test();
endtask

// Discards that want low priority with no low-priority packet buffered
task automatic test_no_low_packet();  /*verilator no_inline_task*/
  int unsigned flow_low;
  int unsigned flow_high_a;
  int unsigned flow_high_b;
  int unsigned flow_filler;
  logic [31:0] data;
  wait_init();
  write_ok(ADDR_CTRL, 1);
  flow_low = fresh_flow();
  flow_high_a = fresh_flow();
  flow_high_b = fresh_flow();
  flow_filler = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * flow_low), flow_word(1, 0, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_high_a), flow_word(1, 1, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_high_b), flow_word(1, 1, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_filler), flow_word(1, 3, 256));

  // Full discard over high packets only falls back to high priority
  use_tx_credits(flow_filler);
  fill_to(corner_full_mark, flow_high_a, flow_high_b);
  wait_cycles(50);
  u_fabric.send_any(flow_high_a, 64);
  wait_cycles(60);
  read_reg(ADDR_DISCARD_COUNT, data);
  tb_note($sformatf(
          "cycle %0d: full %0d, fallback %0d, high %0d, CNT 0x%08h",
          now_cycle(),
          u_scoreboard.model.stat_full,
          u_scoreboard.model.stat_fallback,
          u_scoreboard.model.stat_high_discards,
          data
          ));
  if (u_scoreboard.model.stat_full != 1 || u_scoreboard.model.stat_fallback != 1)
    tb_fail($sformatf("cycle=%0d no single fallback full discard", now_cycle()));
  drain_all();

  // Threshold crossed with high packets only, then one low packet
  use_tx_credits(flow_filler);
  write_ok(ADDR_THRESHOLD, 20);
  for (int unsigned i = 0; i < 10; i++) u_fabric.send_any(flow_high_a, 1000);
  wait_cycles(60);
  read_reg(ADDR_HIGH_CELLS, data);
  read_reg(ADDR_DISCARD_COUNT, data);
  if (u_scoreboard.model.stat_threshold != 0 || u_scoreboard.model.high_cells <= 20)
    tb_fail($sformatf(
            "cycle=%0d H %0d with %0d threshold discards and no low packet",
            now_cycle(),
            u_scoreboard.model.high_cells,
            u_scoreboard.model.stat_threshold
            ));

  // Admit the low packet, which is no head in its own slot, so nothing is due
  u_fabric.send(flow_low, 64, 32'hA0000);
  wait_cycles(60);
  if (u_scoreboard.model.stat_threshold != 0 || u_scoreboard.model.class_packets[0] != 1)
    tb_fail($sformatf(
            "cycle=%0d the admission of the only low packet took %0d threshold discards",
            now_cycle(),
            u_scoreboard.model.stat_threshold
            ));

  // Admit one more high packet once the low flow is visible
  u_fabric.send_any(flow_high_a, 64);
  wait_cycles(60);
  tb_note($sformatf(
          "cycle %0d: H %0d, threshold discards %0d, class 0 pushed out %0d",
          now_cycle(),
          u_scoreboard.model.high_cells,
          u_scoreboard.model.stat_threshold,
          u_scoreboard.model.pushed_out[0]
          ));
  if (u_scoreboard.model.stat_threshold != 1 || u_scoreboard.model.pushed_out[0] != 1)
    tb_fail($sformatf("cycle=%0d the low packet did not take the threshold discard", now_cycle()));
  write_ok(ADDR_THRESHOLD, NUM_CELLS);
  finish_test();
endtask

// The last discard credit goes to an invalid descriptor, not to a due pushout
task automatic test_invalid_last_credit();  /*verilator no_inline_task*/
  int unsigned flow_low;
  int unsigned flow_high;
  int unsigned flow_filler;
  int unsigned decided;
  logic [31:0] data;
  wait_init();
  write_ok(ADDR_CTRL, 1);
  flow_low = fresh_flow();
  flow_high = fresh_flow();
  flow_filler = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * flow_low), flow_word(1, 0, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_high), flow_word(1, 1, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_filler), flow_word(1, 3, 256));
  use_tx_credits(flow_filler);

  // Use every discard credit with invalid descriptors
  u_bufmgr.hold = 1;
  for (int unsigned i = 0; i < DISC_DEPTH; i++) u_fabric.send_any(flow_low, 10 + i);
  wait_cycles(40);
  if (disc_credits_free() != 0)
    tb_fail($sformatf("cycle=%0d %0d discard credits left", now_cycle(), disc_credits_free()));

  // Occupancy above the mark with no credit, and an invalid descriptor waiting
  fill_to(corner_full_mark + 10, flow_low, flow_high);
  u_fabric.send(flow_high, 9300, 32'hE0000);
  wait_cycles(40);
  read_reg(ADDR_OCCUPANCY, data);
  if (u_scoreboard.model.occupancy != corner_full_mark + 10 ||
      u_scoreboard.model.input_queue.size() != 1)
    tb_fail($sformatf(
            "cycle=%0d occupancy %0d with %0d descriptors waiting",
            now_cycle(),
            u_scoreboard.model.occupancy,
            u_scoreboard.model.input_queue.size()
            ));

  // One credit comes back
  decided = u_scoreboard.model.disc_decided;
  discard_one();
  wait_cycles(40);
  tb_note($sformatf(
          "cycle %0d: %0d discard decided, reason %0d, occupancy %0d",
          now_cycle(),
          u_scoreboard.model.disc_decided - decided,
          u_scoreboard.model.disc_expected[$].reason,
          u_scoreboard.model.occupancy
          ));
  if (u_scoreboard.model.disc_decided - decided != 1 ||
      u_scoreboard.model.disc_expected[$].handle != 20'hE0000 ||
      u_scoreboard.model.occupancy != corner_full_mark + 10)
    tb_fail($sformatf(
            "cycle=%0d the returned credit did not go to the invalid descriptor", now_cycle()));
  read_reg(ADDR_OCCUPANCY, data);
  u_bufmgr.hold = 0;
  wait_cycles(100);
  finish_test();
endtask

// One backlogged flow, one enqueue every two cycles, MAC always ready
task automatic test_lone_flow_rate();  /*verilator no_inline_task*/
  int unsigned flow;
  int unsigned start_tx;
  int unsigned start_decided;
  int unsigned departures;
  int unsigned decided;
  real rate;
  wait_init();
  write_ok(ADDR_CTRL, 1);
  flow = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * flow), flow_word(1, 0, 256));
  u_fabric.flows.push_back(flow);
  u_fabric.shares.push_back(1);
  u_fabric.length_mode = 1;
  u_fabric.fixed_length = 64;
  u_fabric.load_percent = 1000;
  u_mac.paced = 0;
  u_mac.stall_permille = 0;

  // Build a backlog behind a held MAC
  u_mac.hold = 1;
  u_fabric.running = 1;
  wait_cycles(600);
  u_mac.hold = 0;
  wait_cycles(2000);

  // Count departures over 20000 cycles
  start_tx = u_scoreboard.tx_count;
  start_decided = u_scoreboard.model.tx_decided;
  wait_cycles(20000);
  departures = u_scoreboard.tx_count - start_tx;
  decided = u_scoreboard.model.tx_decided - start_decided;
  rate = real'(departures) / 10000.0;
  $display(
      "rate: %0d transmits and %0d model departures in 20000 cycles, %.4f per slot, backlog %0d",
      departures, decided, rate, u_scoreboard.model.flow_count[flow]);
  if (u_scoreboard.model.flow_count[flow] == 0)
    tb_fail($sformatf("cycle=%0d the flow ran empty", now_cycle()));
  if (departures < 9990)
    tb_fail($sformatf(
            "cycle=%0d departure rate expected 1.0000 per slot seen %.4f", now_cycle(), rate));
  u_fabric.running = 0;
  finish_test();
endtask

// Flows in buckets of their own in every class, one removal per slot
task automatic test_one_flow_per_bucket();  /*verilator no_inline_task*/
  int unsigned per_class;
  int unsigned flow_total;
  int unsigned weight;
  int unsigned packets_each;
  int unsigned flow_filler;
  int unsigned flows[$];
  int unsigned length;
  int unsigned shared;
  int unsigned bucket_count;
  longint first_cycle;
  longint last_cycle;
  int unsigned window_tx;
  real rate;
  wait_init();
  write_ok(ADDR_CTRL, 1);

  // Step of a 64-byte packet is a whole number of buckets, the largest the check allows
  per_class = weight_limit(8) / 4;
  weight = 4 * per_class;
  flow_total = per_class * NUM_CLASSES;
  packets_each = (NUM_CELLS - 400) / flow_total;
  flow_filler = fresh_flow();
  for (int unsigned c = 0; c < NUM_CLASSES; c++) write_ok(ADDR_BUCKET_SHIFT + 18'(8 * c), 8);
  write_ok(ADDR_FLOW + 18'(4 * flow_filler), flow_word(1, 1, 1));
  for (int unsigned i = 0; i < flow_total; i++) begin
    flows.push_back(fresh_flow());
    write_ok(ADDR_FLOW + 18'(4 * flows[i]), flow_word(1, i / per_class, weight));
  end
  tb_note($sformatf(
          "%0d flows of weight %0d, %0d per class, %0d packets each",
          flow_total,
          weight,
          per_class,
          packets_each
          ));
  use_tx_credits(flow_filler);

  // First packets put each flow in a bucket of its own
  for (int unsigned i = 0; i < flow_total; i++) begin
    length = ((per_class + i % per_class) * 256 + weight - 1) / weight;
    u_fabric.send_any(flows[i], length);
  end
  for (int unsigned n = 1; n < packets_each; n++) begin
    for (int unsigned i = 0; i < flow_total; i++) u_fabric.send_any(flows[i], 64);
    if (n % 20 == 0) tb_note($sformatf("cycle %0d: %0d rounds sent", now_cycle(), n));
  end
  wait_cycles(40);

  // Every bucket in use holds one flow
  shared = 0;
  bucket_count = 0;
  foreach (u_scoreboard.model.bucket_first[k]) begin
    bucket_count++;
    if (u_scoreboard.model.bucket_first[k] != u_scoreboard.model.bucket_last[k]) shared++;
  end
  tb_note($sformatf("cycle %0d: %0d buckets in use, %0d shared", now_cycle(), bucket_count, shared
          ));
  if (bucket_count != flow_total || shared != 0)
    tb_fail($sformatf("cycle=%0d flows do not sit one per bucket", now_cycle()));

  // Drain with the MAC always ready and time the departures
  u_mac.hold = 0;
  while (u_scoreboard.tx_count < TX_DEPTH + 200) @(posedge clk);
  first_cycle = now_cycle();
  window_tx   = u_scoreboard.tx_count;
  while (u_scoreboard.tx_count < TX_DEPTH + flow_total * packets_each - 200) @(posedge clk);
  last_cycle = now_cycle();
  window_tx = u_scoreboard.tx_count - window_tx;
  rate = real'(window_tx) * 2.0 / real'(last_cycle - first_cycle);
  $display("rate: %0d departures in %0d cycles, %.4f per slot", window_tx,
           last_cycle - first_cycle, rate);
  if (rate < 0.999)
    tb_fail($sformatf(
            "cycle=%0d one flow per bucket: removal rate expected 1.0000 per slot seen %.4f",
            now_cycle(),
            rate
            ));
  finish_test();
endtask

// Class 0 departures in the order that the model decides them
bit halves_watch = 0;
int unsigned halves_seen_tx = 0;
int unsigned halves_order[$];

always @(negedge clk) begin
  if (!rst_n) begin
    halves_seen_tx = 0;
  end else begin
    if (halves_watch && u_scoreboard.model.tx_decided != halves_seen_tx &&
        u_scoreboard.model.tx_expected[$].class_id == 0)
      halves_order.push_back(int'(u_scoreboard.model.tx_expected[$].flow));
    halves_seen_tx = u_scoreboard.model.tx_decided;
  end
end

// Both halves of one bucket filled behind a full window, then drained
task automatic test_bucket_halves();  /*verilator no_inline_task*/
  int unsigned ahead[$];
  int unsigned lower[$];
  int unsigned upper[$];
  int unsigned expected[$];
  int unsigned flow_filler;
  int unsigned flow;
  wait_init();
  write_ok(ADDR_CTRL, 1);

  // Bucket width 2^14 and weight 64 put L x 64 in bucket 1 for 256 to 511 bytes,
  // the lower half below 384 bytes
  write_ok(ADDR_BUCKET_SHIFT, 14);
  flow_filler = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * flow_filler), flow_word(1, 1, 256));
  for (int unsigned i = 0; i < 28; i++) begin
    flow = fresh_flow();
    write_ok(ADDR_FLOW + 18'(4 * flow), flow_word(1, 0, 64));
    if (i < 12) ahead.push_back(flow);
    else if (i < 20) lower.push_back(flow);
    else upper.push_back(flow);
  end
  use_tx_credits(flow_filler);
  halves_order.delete();
  halves_watch = 1;

  // Fill the window from bucket 0, then alternate the halves of bucket 1, upper first.
  // The upper flows fall in finish time, which must not change their FIFO order.
  foreach (ahead[i]) u_fabric.send_any(ahead[i], 100);
  for (int unsigned i = 0; i < 8; i++) begin
    u_fabric.send_any(upper[i], 496 - 16 * i);
    u_fabric.send_any(lower[i], 256 + 16 * i);
  end
  wait_cycles(60);
  tb_note($sformatf(
          "cycle %0d: class 0 holds %0d packets", now_cycle(), u_scoreboard.model.class_packets[0]
          ));
  if (u_scoreboard.model.class_packets[0] != 28 || !u_scoreboard.model.bucket_first.exists(
          2
      ) || !u_scoreboard.model.bucket_first.exists(
          3
      ))
    tb_fail($sformatf("cycle=%0d bucket 1 does not hold flows in both halves", now_cycle()));

  // Drain, then compare the order with bucket 0, the lower half and the upper half
  drain_all();
  halves_watch = 0;
  expected = {ahead, lower, upper};
  $display("halves: %0d class 0 departures in the order of the calendar", halves_order.size());
  if (halves_order.size() != expected.size())
    tb_fail($sformatf(
            "cycle=%0d %0d class 0 departures expected, %0d seen",
            now_cycle(),
            expected.size(),
            halves_order.size()
            ));
  foreach (expected[i])
    if (halves_order[i] != expected[i])
      tb_fail($sformatf(
              "cycle=%0d departure %0d of class 0: flow %0d expected, flow %0d seen",
              now_cycle(),
              i,
              expected[i],
              halves_order[i]
              ));
  finish_test();
endtask

// Many flows and their restamps in one bucket
task automatic test_many_flows_bucket();  /*verilator no_inline_task*/
  int unsigned flows[$];
  int unsigned flow_filler;
  int unsigned bucket_count;
  wait_init();
  write_ok(ADDR_CTRL, 1);
  write_ok(ADDR_BUCKET_SHIFT, 24);
  flow_filler = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * flow_filler), flow_word(1, 1, 256));
  for (int unsigned i = 0; i < 200; i++) begin
    flows.push_back(fresh_flow());
    write_ok(ADDR_FLOW + 18'(4 * flows[i]), flow_word(1, 0, 1 + $urandom % 4096));
  end
  use_tx_credits(flow_filler);

  // Five rounds of short packets, all finish times in bucket 0
  for (int unsigned n = 0; n < 5; n++)
    for (int unsigned i = 0; i < 200; i++) u_fabric.send_any(flows[i], 64 + $urandom % 193);
  wait_cycles(40);
  bucket_count = 0;
  foreach (u_scoreboard.model.bucket_first[k]) if (k < 4 * int'(BUCKETS_PER_ZONE)) bucket_count++;
  tb_note($sformatf(
          "cycle %0d: class 0 holds %0d packets in %0d buckets",
          now_cycle(),
          u_scoreboard.model.class_packets[0],
          bucket_count
          ));
  if (bucket_count != 1 || u_scoreboard.model.class_packets[0] != 1000)
    tb_fail($sformatf("cycle=%0d the flows are not in one bucket", now_cycle()));

  // Serve with the MAC always ready while the flows keep sending
  foreach (flows[i]) begin
    u_fabric.flows.push_back(flows[i]);
    u_fabric.shares.push_back(1);
  end
  u_fabric.length_mode = 2;
  u_fabric.min_length = 64;
  u_fabric.max_length = 256;
  u_fabric.load_percent = 100;
  u_mac.hold = 0;
  run_traffic(packets);
  finish_test();
endtask

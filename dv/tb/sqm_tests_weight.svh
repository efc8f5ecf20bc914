// Slushy-QM weight writes under load

localparam int unsigned WEIGHT_SHIFT = 14;
localparam int unsigned WEIGHT_SHARE_WINDOW = 800;
localparam real WEIGHT_SHARE_TOLERANCE = 0.03;

// Flows of the test: the flow whose weight changes, three rivals of class 0,
// and a flow of class 1 that takes the transmit credits
int unsigned weight_flow = 0;
int unsigned weight_rivals[3];
int unsigned weight_rival_values[3] = '{256, 512, 768};
int unsigned weight_filler = 0;
int unsigned weight_value = 256;

// Backlog targets of the feeder, in packets
bit weight_feed_on = 0;
int unsigned weight_target[4];

// Bytes transmitted per flow while a share is measured
bit weight_count_on = 0;
longint weight_bytes_flow = 0;
longint weight_bytes_all = 0;
int unsigned weight_transmits = 0;
longint weight_last_tx_cycle = -1;

// Count transmits at the port, in the middle of the cycle of the transfer
always @(negedge clk) begin
  if (rst_n && tx_valid && tx_ready) begin
    weight_last_tx_cycle = table_cycle;
    if (weight_count_on) begin
      weight_transmits++;
      weight_bytes_all += tx_length;
      if (tx_flow == 14'(weight_flow)) weight_bytes_flow += tx_length;
    end
  end
end

// Packets of a flow that are buffered or wait in the input queue
function automatic int unsigned weight_backlog(int unsigned flow);
  int unsigned count;
  count = u_scoreboard.model.flow_count[flow];
  foreach (u_scoreboard.model.input_queue[i])
  if (u_scoreboard.model.input_queue[i].flow == 14'(flow)) count++;
  return count;
endfunction

function automatic int unsigned weight_fed_flow(int index);
  return (index == 0) ? weight_flow : weight_rivals[index-1];
endfunction

// Wait until every fed flow holds most of its target
task automatic weight_wait_fed();
  bit low;
  do begin
    @(posedge clk);
    low = 0;
    for (int index = 0; index < 4; index++)
    if (weight_backlog(weight_fed_flow(index)) < weight_target[index] * 3 / 4) low = 1;
  end while (low);
endtask

// Keep every fed flow at its backlog target, the neediest first
initial begin
  int pick;
  int unsigned need;
  int unsigned backlog;
  forever begin
    @(posedge clk);
    if (!weight_feed_on || !rst_n) continue;
    pick = -1;
    need = 0;
    for (int index = 0; index < 4; index++) begin
      backlog = weight_backlog(weight_fed_flow(index));
      if (weight_target[index] > backlog && weight_target[index] - backlog > need) begin
        pick = index;
        need = weight_target[index] - backlog;
      end
    end
    if (pick >= 0) u_fabric.send_any(weight_fed_flow(pick), 64 + $urandom % 192);
  end
end

function automatic logic [31:0] weight_word(int unsigned weight);
  return flow_word(1, 0, weight);
endfunction

// Share of service that the inverse weights give the flow while all four are backlogged
function automatic real weight_expected_share(int unsigned weight);
  real total;
  total = 1.0 / real'(weight);
  foreach (weight_rival_values[i]) total += 1.0 / real'(weight_rival_values[i]);
  return (1.0 / real'(weight)) / total;
endfunction

// Write the flow's weight so that the write completes in cycle S(j) + 1
task automatic weight_write_at(longint write_end, int unsigned weight);
  logic [31:0] data;
  bit slverr;
  bit aborted;
  wait_table_cycle(write_end - 4);
  u_apb.access(1, ADDR_FLOW + 18'(4 * weight_flow), weight_word(weight), 4'hF, data, slverr,
               aborted);
  if (slverr || aborted || u_apb.last_end != write_end)
    tb_fail($sformatf(
            "cycle=%0d weight write planned for cycle %0d completed in cycle %0d (%s)",
            now_cycle(),
            write_end,
            u_apb.last_end,
            slverr ? "refused" : "accepted"
            ));
  weight_value = weight;
endtask

// Second cycle of a slot at least some cycles ahead
function automatic longint weight_slot_end(int unsigned ahead);
  longint cycle;
  cycle = table_cycle + longint'(ahead);
  if ((cycle - longint'(INIT_CYCLES)) % 2 == 0) cycle++;
  return cycle;
endfunction

function automatic longint weight_slot_of(longint write_end);
  return (write_end - 1 - longint'(INIT_CYCLES)) / 2;
endfunction

// Measure the flow's share of the transmitted bytes over a window
task automatic weight_measure(string what, int unsigned weight);
  real share;
  real expected;
  weight_bytes_flow = 0;
  weight_bytes_all  = 0;
  weight_transmits  = 0;
  weight_count_on   = 1;
  while (weight_transmits < WEIGHT_SHARE_WINDOW) @(posedge clk);
  weight_count_on = 0;
  share = real'(weight_bytes_flow) / real'(weight_bytes_all);
  expected = weight_expected_share(weight);
  $display("share: %s, weight %0d, backlogs %0d %0d %0d %0d: %.4f of %0d bytes, expected %.4f",
           what, weight, weight_backlog(weight_flow), weight_backlog(weight_rivals[0]),
           weight_backlog(weight_rivals[1]), weight_backlog(weight_rivals[2]), share,
           weight_bytes_all, expected);
  if (share < expected - WEIGHT_SHARE_TOLERANCE || share > expected + WEIGHT_SHARE_TOLERANCE)
    tb_fail($sformatf(
            "cycle=%0d share %s: expected %.4f seen %.4f", now_cycle(), what, expected, share));
endtask

// Change the weight of a flow with a deep backlog and measure the share after it
task automatic weight_deep_change(int unsigned weight);
  longint write_end;
  weight_wait_fed();
  write_end = weight_slot_end(8 + $urandom % 40);
  weight_write_at(write_end, weight);
  tb_note($sformatf(
          "cycle %0d: weight %0d written in slot %0d with %0d packets of the flow buffered or waiting",
          write_end,
          weight,
          weight_slot_of(
              write_end
          ),
          weight_backlog(
              weight_flow
          )
          ));

  // Skip the transmit queue and the head, which keep their finish times
  while (u_scoreboard.model.slot < weight_slot_of(write_end) + WEIGHT_LATENCY) @(posedge clk);
  wait_transmits(TX_DEPTH + 4);
  weight_measure("after the write", weight);
endtask

task automatic wait_transmits(int unsigned count);
  int unsigned start;
  start = u_scoreboard.tx_count;
  while (u_scoreboard.tx_count < start + count) @(posedge clk);
endtask

// Deep backlog of the flow while its weight changes twice
task automatic weight_phase_deep();
  tb_note("deep backlog: 200 packets of the flow, 24 of each rival");
  weight_target = '{200, 24, 24, 24};
  u_mac.paced = 1;
  u_mac.stall_permille = 0;
  u_mac.hold = 0;
  weight_feed_on = 1;
  weight_wait_fed();
  wait_transmits(100);
  weight_measure("before the writes", weight_value);
  weight_deep_change(1024);
  weight_deep_change(128);
  weight_feed_on = 0;
  drain_all();
endtask

// Write one of the weights at random points, each a few slots ahead
task automatic weight_random_writes(int unsigned writes, int unsigned gap, int unsigned spread,
                                    int unsigned weights[5]);
  for (int unsigned i = 0; i < writes; i++) begin
    wait_cycles(gap + $urandom % spread);
    weight_write_at(weight_slot_end(8 + $urandom % 3), weights[$urandom%5]);
  end
endtask

// Writes at random points while the flow holds one or two packets
task automatic weight_phase_shallow(int unsigned writes);
  int unsigned limit;
  int unsigned weights[5];
  tb_note($sformatf("shallow backlog: %0d writes while the flow's head is held", writes));
  limit = weight_limit(WEIGHT_SHIFT);
  weights = '{128, 256, 640, 1024, limit};
  weight_target = '{2, 16, 16, 16};
  u_mac.paced = 1;
  u_mac.stall_permille = 5;
  u_mac.max_stall = 20;
  weight_feed_on = 1;
  wait_cycles(400);
  weight_random_writes(writes, 40, 200, weights);
  weight_feed_on = 0;
  u_mac.stall_permille = 0;
  drain_all();
endtask

// Restore the weight while the flow is idle, so that the next round starts from it
task automatic weight_restore(int unsigned weight);
  write_ok(ADDR_FLOW + 18'(4 * weight_flow), weight_word(weight));
  weight_value = weight;
  wait_cycles(8);
endtask

// First slot that can use the credit of a transmit transfer in a cycle
function automatic longint weight_credit_slot(longint transfer);
  return (transfer + longint'(CREDIT_LATENCY) - longint'(INIT_CYCLES) + 1) / 2;
endfunction

// Position of a handle in the transmit log
function automatic int weight_position(int unsigned handle);
  foreach (u_scoreboard.tx_log[i]) if (u_scoreboard.tx_log[i] == handle) return i;
  return -1;
endfunction

// The head leaves in slot k, with the write in S(j) + 1 and one transmit
// transfer in cycle S(j) + offset that frees the credit. The next packet's
// stamp takes the new weight when k >= j + WEIGHT_LATENCY.
task automatic weight_restamp_round(int offset);
  longint write_end;
  longint pulse;
  longint slot_j;
  longint slot_k;
  int unsigned head_handle;
  int unsigned next_handle;
  int unsigned rival_handle;
  bit expect_new;
  bit seen_new;

  // Head at 16384, next packet 32768 or 131072 later, rival at 65536
  weight_restore(256);
  use_tx_credits(weight_filler);
  u_scoreboard.keep_log = 1;
  u_scoreboard.tx_log.delete();
  head_handle = pool.next_free();
  u_fabric.send(weight_flow, 64, head_handle);
  next_handle = pool.next_free();
  u_fabric.send(weight_flow, 128, next_handle);
  rival_handle = pool.next_free();
  u_fabric.send(weight_rivals[0], 256, rival_handle);
  wait_cycles(30);

  // Place the write and the single transmit transfer
  write_end = weight_slot_end(24);
  slot_j = weight_slot_of(write_end);
  pulse = write_end - 1 + longint'(offset);
  fork
    weight_write_at(write_end, 1024);
    begin
      wait_table_cycle(pulse - 1);
      u_mac.hold = 0;
      wait_table_cycle(pulse);
      u_mac.hold = 1;
    end
  join
  wait_cycles(20);
  slot_k = u_scoreboard.model.removed_slot[weight_flow];
  if (weight_last_tx_cycle != pulse || u_scoreboard.tx_count == 0)
    tb_fail($sformatf(
            "cycle=%0d transmit transfer planned in cycle %0d, last seen in %0d",
            now_cycle(),
            pulse,
            weight_last_tx_cycle
            ));
  if (slot_k != weight_credit_slot(pulse))
    tb_fail($sformatf(
            "cycle=%0d head removed in slot %0d, expected %0d",
            now_cycle(),
            slot_k,
            weight_credit_slot(
                pulse
            )
            ));
  expect_new = slot_k >= slot_j + WEIGHT_LATENCY;
  drain_all();
  u_scoreboard.keep_log = 0;
  seen_new = weight_position(next_handle) > weight_position(rival_handle);
  tb_note($sformatf(
          "write in slot %0d, head removed in slot %0d, next packet stamped with the %s weight",
          slot_j,
          slot_k,
          seen_new ? "new" : "old"
          ));
  if (weight_position(head_handle) > weight_position(rival_handle) || seen_new != expect_new)
    tb_fail($sformatf(
            "restamp in slot j + %0d: expected the %s weight",
            slot_k - slot_j,
            expect_new ? "new" : "old"
            ));
endtask

// A descriptor of the idle flow transfers in cycle w - offset, where the write
// completes in cycle w = S(j) + 1, and is admitted in the first slot k that it
// can reach. Its stamp takes the new weight when k >= j + WEIGHT_LATENCY.
task automatic weight_waiting_round(int unsigned offset);
  longint write_end;
  longint transfer;
  longint slot_j;
  longint slot_k;
  int unsigned flow_handle;
  int unsigned rival_handle;
  bit expect_new;
  bit seen_new;

  // Rival at 51200, the flow at 25600 with the old weight and 102400 with the new
  weight_restore(256);
  use_tx_credits(weight_filler);
  u_scoreboard.keep_log = 1;
  u_scoreboard.tx_log.delete();
  rival_handle = pool.next_free();
  u_fabric.send(weight_rivals[0], 200, rival_handle);
  wait_cycles(20);

  write_end = weight_slot_end(24);
  slot_j = weight_slot_of(write_end);
  transfer = write_end - longint'(offset);
  fork
    weight_write_at(write_end, 1024);
    begin
      wait_table_cycle(transfer - 1);
      flow_handle = pool.next_free();
      u_fabric.send(weight_flow, 100, flow_handle);
    end
  join
  if (u_scoreboard.last_enqueue != transfer)
    tb_fail($sformatf(
            "cycle=%0d transfer planned in cycle %0d, seen in %0d",
            now_cycle(),
            transfer,
            u_scoreboard.last_enqueue
            ));
  wait_cycles(20);
  slot_k = u_scoreboard.model.left_slot[weight_flow];
  if (slot_k != (transfer + longint'(ENQ_LATENCY) - longint'(INIT_CYCLES) + 1) / 2)
    tb_fail($sformatf(
            "cycle=%0d descriptor of cycle %0d admitted in slot %0d", now_cycle(), transfer, slot_k
            ));
  expect_new = slot_k >= slot_j + WEIGHT_LATENCY;
  drain_all();
  u_scoreboard.keep_log = 0;
  seen_new = weight_position(flow_handle) > weight_position(rival_handle);
  tb_note($sformatf(
          "write in slot %0d, transfer in cycle w - %0d, stamped in slot %0d with the %s weight",
          slot_j,
          offset,
          slot_k,
          seen_new ? "new" : "old"
          ));
  if (seen_new != expect_new)
    tb_fail(
        $sformatf(
        "stamp in slot j + %0d: expected the %s weight", slot_k - slot_j, expect_new ? "new" : "old"
        ));
endtask

// Write while the buffer is held full, the flow holds packets and one of its
// descriptors waits for room
task automatic weight_phase_blocked();
  weight_restore(256);
  write_ok(ADDR_STATUS, 2);
  use_tx_credits(weight_filler);
  for (int unsigned i = 0; i < 20; i++) u_fabric.send_any(weight_flow, 64 + $urandom % 300);
  for (int unsigned i = 0; i < 3; i++) u_fabric.send_any(weight_rivals[i], 64 + $urandom % 300);
  wait_filler = weight_filler;
  block_admission();
  u_fabric.send_any(weight_flow, 300);
  wait_cycles(40);
  if (u_scoreboard.model.flow_count[weight_flow] == 0 || u_scoreboard.model.input_queue.size() != 1)
    tb_fail($sformatf(
            "cycle=%0d %0d descriptors wait, expected 1 of flow %0d",
            now_cycle(),
            u_scoreboard.model.input_queue.size(),
            weight_flow
            ));
  weight_write_at(weight_slot_end(8), 1024);
  tb_note($sformatf(
          "cycle %0d: weight written with %0d packets of the flow buffered and one waiting",
          now_cycle(),
          u_scoreboard.model.flow_count[weight_flow]
          ));
  for (int unsigned i = 0; i < 4; i++) u_fabric.send_any(weight_flow, 64 + $urandom % 300);
  drain_all();
endtask

// Weight changes of a backlogged flow under load, against the model and the measured share
task automatic test_weight_backlog();  /*verilator no_inline_task*/
  wait_init();
  write_ok(ADDR_CTRL, 1);
  write_ok(ADDR_BUCKET_SHIFT, WEIGHT_SHIFT);
  weight_flow = fresh_flow();
  foreach (weight_rivals[i]) weight_rivals[i] = fresh_flow();
  weight_filler = fresh_flow();
  wait_fill_a   = fresh_flow();
  wait_fill_b   = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * weight_flow), weight_word(256));
  foreach (weight_rivals[i])
    write_ok(ADDR_FLOW + 18'(4 * weight_rivals[i]), weight_word(weight_rival_values[i]));
  write_ok(ADDR_FLOW + 18'(4 * weight_filler), flow_word(1, 1, 256));
  write_ok(ADDR_FLOW + 18'(4 * wait_fill_a), flow_word(1, 3, 256));
  write_ok(ADDR_FLOW + 18'(4 * wait_fill_b), flow_word(1, 1, 300));
  u_bufmgr.busy_permille = 0;

  weight_phase_deep();
  weight_phase_shallow(20);

  tb_note("head held: one removal placed around the write");
  for (int offset = -2; offset <= 3; offset++) weight_restamp_round(offset);

  tb_note("descriptor waiting: admission placed around the write");
  for (int offset = 7; offset >= 0; offset--) weight_waiting_round(offset);

  tb_note("descriptor waiting behind a full buffer");
  weight_phase_blocked();
  finish_test();
endtask

// Flows of class 0 ahead of the unfetched flow, counted in head window entries
localparam int unsigned UNFETCHED_WINDOW = 8;
localparam int unsigned UNFETCHED_PACKETS = 4;
int unsigned unfetched_rivals[$];

// First removal of the flow after a write, from the model
bit unfetched_watch = 0;
longint unfetched_first_slot = -1;
longint unfetched_seen_slot = -1;

// Note the slot of that removal
always @(negedge clk) begin
  if (rst_n && unfetched_watch && unfetched_first_slot < 0 &&
      u_scoreboard.model.removed_slot[weight_flow] != unfetched_seen_slot)
    unfetched_first_slot = u_scoreboard.model.removed_slot[weight_flow];
end

// Rounds of each relation between the write slot j and the flow's first removal slot k
int unsigned unfetched_before = 0;
int unsigned unfetched_edge = 0;
int unsigned unfetched_after = 0;

// The flow's packets wait behind a held MAC, in bucket 1 behind the first
// packets of every rival, so that its entry is not in the head window. The
// released MAC drains one packet per slot, and the write completes in the
// second cycle of a slot near the release, before or after the walker fetches
// the flow. Every stamp of the flow must follow the rule of slot
// j + WEIGHT_LATENCY, which the scoreboard checks against the model.
task automatic unfetched_round(int unsigned rivals, int offset, int unsigned weight);
  longint release_cycle;
  longint write_end;
  longint slot_j;
  longint slot_k;

  // Queue the rivals first, one packet of each in turn, then the flow
  weight_restore(256);
  use_tx_credits(weight_filler);
  for (int unsigned n = 0; n < UNFETCHED_PACKETS; n++)
    for (int unsigned i = 0; i < rivals; i++) u_fabric.send_any(unfetched_rivals[i], 64 + 8 * n);
  for (int unsigned n = 0; n < UNFETCHED_PACKETS; n++)
    u_fabric.send_any(weight_flow, 64 + $urandom % 64);
  wait_cycles(20);
  if (u_scoreboard.model.flow_count[weight_flow] != UNFETCHED_PACKETS)
    tb_fail($sformatf(
            "cycle=%0d %0d packets of the flow buffered, expected %0d",
            now_cycle(),
            u_scoreboard.model.flow_count[weight_flow],
            UNFETCHED_PACKETS
            ));

  // Release the MAC and place the write around it
  release_cycle = weight_slot_end(40);
  write_end = release_cycle + 2 * longint'(offset);
  if (write_end < table_cycle + 8) tb_fail("write planned too early");
  slot_j = weight_slot_of(write_end);
  unfetched_seen_slot = u_scoreboard.model.removed_slot[weight_flow];
  unfetched_first_slot = -1;
  unfetched_watch = 1;
  fork
    weight_write_at(write_end, weight);
    begin
      wait_table_cycle(release_cycle - 1);
      u_mac.hold = 0;
    end
  join
  drain_all();
  unfetched_watch = 0;
  slot_k = unfetched_first_slot;
  if (slot_k < 0) tb_fail($sformatf("cycle=%0d the flow never left", now_cycle()));

  // Count where the first restamp falls against the write
  if (slot_k < slot_j + WEIGHT_LATENCY - 1) unfetched_before++;
  else if (slot_k <= slot_j + WEIGHT_LATENCY) unfetched_edge++;
  else unfetched_after++;
  tb_note($sformatf(
          "%0d rivals, weight %0d written in slot %0d, first removal of the flow in slot j %s %0d",
          rivals,
          weight,
          slot_j,
          (slot_k >= slot_j) ? "+" : "-",
          (slot_k >= slot_j) ? slot_k - slot_j : slot_j - slot_k
          ));
endtask

// Random traffic of the flow and its rivals at full load, with the flow's
// weight rewritten at random points while its backlog sits behind the window
task automatic unfetched_load(int unsigned writes);
  int unsigned limit;
  int unsigned weights[5];
  limit   = weight_limit(WEIGHT_SHIFT);
  weights = '{32, 256, 700, 1024, limit};
  tb_note($sformatf("random traffic: %0d writes under load", writes));
  u_fabric.flows.delete();
  u_fabric.shares.delete();
  u_fabric.flows.push_back(weight_flow);
  u_fabric.shares.push_back(4 * unfetched_rivals.size());
  foreach (unfetched_rivals[i]) begin
    u_fabric.flows.push_back(unfetched_rivals[i]);
    u_fabric.shares.push_back(4);
  end
  u_fabric.length_mode = 2;
  u_fabric.min_length = 64;
  u_fabric.max_length = 256;
  u_fabric.burst_mean = 4;
  u_fabric.load_percent = 105;
  u_mac.hold = 0;
  u_mac.paced = 1;
  u_mac.stall_permille = 5;
  u_mac.max_stall = 20;
  u_fabric.running = 1;
  weight_random_writes(writes, 60, 240, weights);
  u_fabric.running = 0;
  u_mac.stall_permille = 0;
  drain_all();
endtask

// Writes to a flow whose packets sit behind many others of its class
task automatic test_weight_unfetched();  /*verilator no_inline_task*/
  int unsigned limit;
  int unsigned weights[3];
  int unsigned rounds;
  wait_init();
  write_ok(ADDR_CTRL, 1);
  write_ok(ADDR_BUCKET_SHIFT, WEIGHT_SHIFT);
  weight_flow   = fresh_flow();
  weight_filler = fresh_flow();
  for (int unsigned i = 0; i < 2 * UNFETCHED_WINDOW; i++) unfetched_rivals.push_back(fresh_flow());
  write_ok(ADDR_FLOW + 18'(4 * weight_flow), weight_word(256));
  foreach (unfetched_rivals[i])
    write_ok(ADDR_FLOW + 18'(4 * unfetched_rivals[i]), weight_word(256));
  write_ok(ADDR_FLOW + 18'(4 * weight_filler), flow_word(1, 1, 256));
  u_bufmgr.busy_permille = 0;
  limit = weight_limit(WEIGHT_SHIFT);
  weights = '{64, 1024, limit};

  // Sweep the write from before the release to past the flow's first removal
  rounds = 0;
  for (
      int unsigned rivals = UNFETCHED_WINDOW;
      rivals <= 2 * UNFETCHED_WINDOW;
      rivals += UNFETCHED_WINDOW / 2
  ) begin
    tb_note($sformatf("%0d rivals ahead of the flow in class 0", rivals));
    for (int offset = -4; offset <= int'(rivals) + 6; offset++) begin
      unfetched_round(rivals, offset, weights[rounds%3]);
      rounds++;
    end
  end
  tb_note($sformatf(
          "%0d rounds: first removal before slot j + %0d in %0d, at j + %0d or j + %0d in %0d, later in %0d",
          rounds,
          WEIGHT_LATENCY - 1,
          unfetched_before,
          WEIGHT_LATENCY - 1,
          WEIGHT_LATENCY,
          unfetched_edge,
          unfetched_after
          ));
  if (unfetched_before == 0 || unfetched_edge == 0 || unfetched_after == 0)
    tb_fail("the writes did not fall on every side of the flow's first removal");
  weight_restore(256);
  unfetched_load(40);
  finish_test();
endtask

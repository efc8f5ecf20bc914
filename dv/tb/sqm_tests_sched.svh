// Slushy-QM scheduling tests

localparam int unsigned FAIR_FLOWS = 64;
localparam longint FAIR_NONE = -(longint'(1) << 62);

// Fairness checker state
bit fair_on = 0;
int fair_index[int];
int unsigned fair_flows[$];
longint fair_weight[FAIR_FLOWS];
longint fair_width = 0;
longint fair_lmax[FAIR_FLOWS];
bit fair_active[FAIR_FLOWS];
longint fair_service[FAIR_FLOWS];
longint fair_low[FAIR_FLOWS][FAIR_FLOWS];
longint fair_high[FAIR_FLOWS][FAIR_FLOWS];
longint fair_low_slot[FAIR_FLOWS][FAIR_FLOWS];
longint fair_high_slot[FAIR_FLOWS][FAIR_FLOWS];
longint fair_checks = 0;
longint fair_departures = 0;
int unsigned fair_violations = 0;
int unsigned fair_periods = 0;
longint fair_worst_excess = FAIR_NONE;
real fair_worst_ratio = 0.0;
string fair_worst_text = "";
string fair_first_text = "";
string fair_round_text = "";

// Backlog feeder state
bit feed_on = 0;
bit feed_gate = 0;
int unsigned feed_low = 3;
int unsigned feed_count[FAIR_FLOWS];
int unsigned feed_target[FAIR_FLOWS];
int unsigned feed_min_length[FAIR_FLOWS];
int unsigned feed_max_length[FAIR_FLOWS];
int unsigned feed_sequence[FAIR_FLOWS][$];
bit feed_fixed[FAIR_FLOWS];

function automatic void fair_clear();
  fair_index.delete();
  fair_flows.delete();
  fair_checks = 0;
  fair_departures = 0;
  fair_violations = 0;
  fair_periods = 0;
  fair_worst_excess = FAIR_NONE;
  fair_worst_ratio = 0.0;
  fair_worst_text = "";
  fair_first_text = "";
  fair_round_text = "";
endfunction

// Watch a flow of the checked class
function automatic void fair_watch(int unsigned flow, longint weight);
  int index;
  index = fair_flows.size();
  fair_index[flow] = index;
  fair_flows.push_back(flow);
  fair_weight[index] = weight;
  fair_lmax[index] = 0;
  fair_active[index] = 0;
  fair_service[index] = 0;
  feed_count[index] = 0;
  feed_target[index] = 0;
  feed_min_length[index] = 64;
  feed_max_length[index] = 64;
  feed_fixed[index] = 0;
  feed_sequence[index].delete();
  u_scoreboard.model.keep_flow_events = 1;
endfunction

// Open every pair of a flow whose backlog begins in a slot
function automatic void fair_begin(int a, longint slot);
  int first;
  int second;
  longint difference;
  fair_active[a] = 1;
  fair_periods++;
  foreach (fair_flows[b]) begin
    if (b != a && fair_active[b]) begin
      first = (a < b) ? a : b;
      second = (a < b) ? b : a;
      difference = fair_service[first] - fair_service[second];
      fair_low[first][second] = difference;
      fair_high[first][second] = difference;
      fair_low_slot[first][second] = slot;
      fair_high_slot[first][second] = slot;
    end
  end
endfunction

function automatic string fair_pair_text(int first, int second, longint spread, longint bound,
                                         longint since);
  return $sformatf(
      "flows %0d (w %0d, Lmax %0d) and %0d (w %0d, Lmax %0d): %0d apart since slot %0d, bound %0d",
      fair_flows[first],
      fair_weight[first],
      fair_lmax[first],
      fair_flows[second],
      fair_weight[second],
      fair_lmax[second],
      spread,
      since,
      bound
  );
endfunction

// Check every interval of the pair's common backlog that ends now
function automatic void fair_check_pair(int a, int b, longint slot);
  int first;
  int second;
  longint difference;
  longint spread;
  longint since;
  longint bound;
  longint excess;
  real ratio;
  first = (a < b) ? a : b;
  second = (a < b) ? b : a;
  difference = fair_service[first] - fair_service[second];
  if (difference < fair_low[first][second]) begin
    fair_low[first][second] = difference;
    fair_low_slot[first][second] = slot;
  end
  if (difference > fair_high[first][second]) begin
    fair_high[first][second] = difference;
    fair_high_slot[first][second] = slot;
  end
  spread = difference - fair_low[first][second];
  since  = fair_low_slot[first][second];
  if (fair_high[first][second] - difference > spread) begin
    spread = fair_high[first][second] - difference;
    since  = fair_high_slot[first][second];
  end
  bound = fair_lmax[first] * fair_weight[first] + fair_lmax[second] * fair_weight[second] +
      fair_width;
  excess = spread - bound;
  ratio = real'(spread) / real'(bound);
  fair_checks++;
  if (ratio > fair_worst_ratio) fair_worst_ratio = ratio;
  if (excess > fair_worst_excess) begin
    fair_worst_excess = excess;
    fair_worst_text =
        $sformatf("slot %0d, %s", slot, fair_pair_text(first, second, spread, bound, since));
  end
  if (excess > 0) begin
    if (fair_violations == 0)
      fair_first_text = $sformatf(
          "slot %0d, %s", slot, fair_pair_text(first, second, spread, bound, since)
      );
    if (fair_round_text == "")
      fair_round_text = $sformatf(
          "cycle %0d, %s", now_cycle(), fair_pair_text(first, second, spread, bound, since)
      );
    fair_violations++;
  end
endfunction

// Follow a watched flow through one admission or removal of the model. A
// backlog begins with the admission that leaves one packet in the flow and
// ends with the removal that leaves none. A removal counts as service, a
// pushout as a fictitious transmission.
function automatic void fair_event(flow_event_t change);
  int a;
  if (!fair_index.exists(change.flow)) return;
  a = fair_index[change.flow];
  if (!fair_active[a] && !(change.admission && change.packets == 1))
    tb_fail($sformatf(
            "fairness: %s of flow %0d in slot %0d outside a backlog that the checker saw begin",
            change.admission ? "admission" : "removal",
            change.flow,
            change.slot
            ));
  if (change.admission) begin
    if (longint'(change.length) > fair_lmax[a]) fair_lmax[a] = change.length;
    if (change.packets == 1) fair_begin(a, change.slot);
    return;
  end
  fair_service[a] += longint'(change.length) * fair_weight[a];
  fair_departures++;
  foreach (fair_flows[b]) if (b != a && fair_active[b]) fair_check_pair(a, b, change.slot);
  if (change.packets == 0) fair_active[a] = 0;
endfunction

function automatic void fair_report(string what);
  $display("fairness: %s: %0d removals, %0d pair checks, %0d violations, %0d backlog periods",
           what, fair_departures, fair_checks, fair_violations, fair_periods);
  $display("fairness: largest excess over the bound %0d (1/256 virtual bytes), largest ratio %.4f",
           fair_worst_excess, fair_worst_ratio);
  $display("fairness: worst pair at %s", fair_worst_text);
  if (fair_violations != 0) $display("fairness: first violation at %s", fair_first_text);
endfunction

// Take the model's admissions and removals after each slot it steps
always @(negedge clk) begin
  flow_event_t change;
  if (!rst_n) begin
    fair_on = 0;
  end else begin
    while (u_scoreboard.model.flow_events.size() != 0) begin
      change = u_scoreboard.model.flow_events.pop_front();
      if (fair_on) fair_event(change);
    end
  end
end

// Count the packets of each watched flow between the ports
function automatic void feed_arrival(int unsigned flow);
  if (fair_index.exists(flow)) feed_count[fair_index[flow]]++;
endfunction

function automatic void feed_removal(int unsigned flow);
  int a;
  if (!fair_index.exists(flow)) return;
  a = fair_index[flow];
  if (feed_count[a] != 0) feed_count[a]--;
endfunction

always @(posedge clk) begin
  if (rst_n) begin
    if (tx_valid && tx_ready) feed_removal(tx_flow);
    if (disc_valid && disc_ready && disc_reason <= 3'(REASON_PUSHOUT_THRESHOLD))
      feed_removal(disc_flow);
    if (enq_valid && enq_ready && enq_length >= 64 && enq_length <= 9216) feed_arrival(enq_flow);
  end
end

function automatic bit feed_more(int a);
  return !feed_fixed[a] || feed_sequence[a].size() != 0;
endfunction

// Take the next length of a fed flow
function automatic int unsigned feed_length(int a);
  if (feed_fixed[a]) return feed_sequence[a].pop_front();
  return feed_min_length[a] + $urandom % (feed_max_length[a] - feed_min_length[a] + 1);
endfunction

// Keep every watched flow at its target backlog, the neediest flow first
initial begin
  int pick;
  int unsigned need;
  int unsigned length;
  forever begin
    @(posedge clk);
    if (!feed_on || !rst_n) continue;
    pick = -1;
    need = 0;
    foreach (fair_flows[a]) begin
      if (feed_target[a] > feed_count[a] && feed_target[a] - feed_count[a] > need && feed_more(
              a
          )) begin
        pick = a;
        need = feed_target[a] - feed_count[a];
      end
    end
    if (pick < 0) continue;
    length = feed_length(pick);
    u_fabric.send_any(fair_flows[pick], length);
  end
end

// Hold the MAC while a fed flow runs low
always @(posedge clk) begin
  bit low;
  if (feed_gate && rst_n) begin
    low = 0;
    foreach (fair_flows[a])
    if (feed_count[a] < feed_low && feed_target[a] != 0 && feed_more(a)) low = 1;
    u_mac.hold = low;
  end
end

// Smallest bucket shift whose zone takes the largest step of a weight
function automatic int unsigned shift_for(longint weight);
  int unsigned shift;
  shift = 0;
  while (longint'(weight_limit(shift)) < weight) shift++;
  return shift;
endfunction

// 64 flows of one class, rates spanning 1:1000, checked on every removal
task automatic test_fairness();  /*verilator no_inline_task*/
  longint weights[FAIR_FLOWS];
  longint slowest;
  longint fastest;
  int unsigned flows[FAIR_FLOWS];
  int unsigned shift;
  int unsigned flow_filler;
  int unsigned lmax_choices[8] = '{64, 128, 256, 512, 1024, 1518, 4096, 9216};
  int unsigned cells_total;
  int unsigned budget;
  int unsigned largest;
  int unsigned removals;
  real rate_sum;
  real share;
  wait_init();
  write_ok(ADDR_CTRL, 1);
  fair_clear();

  // Weights with fraction bits, evenly spread on a log scale
  fastest = 192 + $urandom % 128;
  slowest = 1000 * fastest;
  for (int i = 0; i < FAIR_FLOWS; i++) begin
    weights[i] = longint'(real'(fastest) * (1000.0 ** (real'(i) / real'(FAIR_FLOWS - 1))));
    if (i != 0 && i != FAIR_FLOWS - 1) weights[i] += $urandom % 97;
    if (weights[i] > slowest) weights[i] = slowest;
  end
  weights[FAIR_FLOWS-1] = slowest;
  shift = shift_for(slowest);
  fair_width = longint'(1) << shift;
  write_ok(ADDR_BUCKET_SHIFT, shift);
  tb_note($sformatf(
          "weights %0d to %0d (1/256 byte), bucket shift %0d, bucket width %0d",
          fastest,
          slowest,
          shift,
          fair_width
          ));

  // Flows in random order of weight, random largest packet
  flow_filler = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * flow_filler), flow_word(1, 1, 256));
  rate_sum = 0.0;
  for (int i = 0; i < FAIR_FLOWS; i++) rate_sum += 1.0 / real'(weights[i]);
  for (int i = 0; i < FAIR_FLOWS; i++) begin
    int j;
    longint swap;
    j = $urandom % (i + 1);
    swap = weights[i];
    weights[i] = weights[j];
    weights[j] = swap;
  end
  for (int i = 0; i < FAIR_FLOWS; i++) begin
    flows[i] = fresh_flow();
    write_ok(ADDR_FLOW + 18'(4 * flows[i]), flow_word(1, 0, weights[i]));
    fair_watch(flows[i], weights[i]);
    share = (1.0 / real'(weights[i])) / rate_sum;
    feed_target[i] = 6 + int'(40.0 * share);
    feed_max_length[i] = lmax_choices[$urandom%8];
    feed_min_length[i] = 64;
  end

  // Keep the backlog below the full mark
  budget = (NUM_CELLS - 72) * 3 / 4;
  forever begin
    cells_total = 0;
    largest = 0;
    for (int i = 0; i < FAIR_FLOWS; i++) begin
      cells_total += (feed_target[i] + 1) * ((feed_max_length[i] + 255) / 256);
      if (feed_target[i] * feed_max_length[i] > feed_target[largest] * feed_max_length[largest])
        largest = i;
    end
    if (cells_total <= budget) break;
    feed_max_length[largest] = (feed_max_length[largest] > 128) ? feed_max_length[largest] / 2 : 64;
  end
  tb_note($sformatf("backlog targets hold up to %0d cells", cells_total));

  // Fill every flow behind a held MAC, then release it
  use_tx_credits(flow_filler);
  u_mac.paced = 1;
  u_mac.stall_permille = 5;
  u_mac.max_stall = 40;
  fair_on = 1;
  feed_on = 1;
  for (int i = 0; i < FAIR_FLOWS; i++) while (feed_count[i] < feed_target[i]) @(posedge clk);
  wait_cycles(40);
  feed_gate = 1;
  tb_note($sformatf("cycle %0d: %0d flows backlogged, MAC released", now_cycle(), FAIR_FLOWS));

  // Serve until enough removals were checked
  removals = packets;
  while (fair_departures < removals) begin
    wait_cycles(1000);
    if (now_cycle() % 20000 < 1000)
      tb_note($sformatf(
              "cycle %0d: %0d removals, %0d pair checks, excess so far %0d",
              now_cycle(),
              fair_departures,
              fair_checks,
              fair_worst_excess
              ));
  end
  feed_on = 0;
  feed_gate = 0;
  u_mac.hold = 0;
  while (u_fabric.pending) @(posedge clk);
  drain_all();
  fair_on = 0;
  fair_report("64 flows");
  if (fair_violations != 0)
    tb_miss("fairness bound broken", $sformatf(
            "%0d times, largest excess %0d", fair_violations, fair_worst_excess));
  finish_test();
endtask

// Two flows of one class leave in insertion order within a bucket. I sends
// large packets and then small ones, J small and then large, so each in turn
// leaves a bucket early and waits a whole bucket for the other.
task automatic test_fairness_bucket_order();  /*verilator no_inline_task*/
  int unsigned flow_x;
  int unsigned flow_i;
  int unsigned flow_j;
  int unsigned flow_filler;
  int unsigned shift;
  longint weight;
  int unsigned large_count;
  int unsigned small_count;
  wait_init();
  write_ok(ADDR_CTRL, 1);
  fair_clear();

  // X at inverse weight 100000 sets the bucket width
  shift = shift_for(100000 * 256);
  fair_width = longint'(1) << shift;
  weight = fair_width / 16384;
  write_ok(ADDR_BUCKET_SHIFT, shift);
  flow_x = fresh_flow();
  flow_i = fresh_flow();
  flow_j = fresh_flow();
  flow_filler = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * flow_x), flow_word(1, 0, 100000 * 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_i), flow_word(1, 0, weight));
  write_ok(ADDR_FLOW + 18'(4 * flow_j), flow_word(1, 0, weight));
  write_ok(ADDR_FLOW + 18'(4 * flow_filler), flow_word(1, 1, 256));
  tb_note($sformatf(
          "bucket shift %0d, width %0d; X %0d at w 25600000, I %0d and J %0d at w %0d",
          shift,
          fair_width,
          flow_x,
          flow_i,
          flow_j,
          weight
          ));

  // Three buckets of each packet size
  large_count = 3 * 16384 / 640 + 2;
  small_count = 3 * 16384 / 64 + 2;
  fair_watch(flow_i, weight);
  fair_watch(flow_j, weight);
  for (int a = 0; a < 2; a++) begin
    feed_fixed[a]  = 1;
    feed_target[a] = 40;
  end
  for (int unsigned n = 0; n < large_count; n++) feed_sequence[0].push_back(640);
  for (int unsigned n = 0; n < small_count; n++) feed_sequence[0].push_back(64);
  for (int unsigned n = 0; n < small_count; n++) feed_sequence[1].push_back(64);
  for (int unsigned n = 0; n < large_count; n++) feed_sequence[1].push_back(640);

  // I is inserted ahead of J
  use_tx_credits(flow_filler);
  u_mac.paced = 1;
  fair_on = 1;
  u_fabric.send_any(flow_i, feed_sequence[0].pop_front());
  u_fabric.send_any(flow_j, feed_sequence[1].pop_front());
  feed_on = 1;
  while (feed_count[0] < 40 || feed_count[1] < 40) @(posedge clk);
  wait_cycles(40);
  feed_gate = 1;
  feed_low  = 20;

  // Serve until one flow has sent its whole sequence
  while ((feed_sequence[0].size() != 0 || feed_count[0] != 0) &&
         (feed_sequence[1].size() != 0 || feed_count[1] != 0)) begin
    wait_cycles(1000);
    if (now_cycle() % 10000 < 1000)
      tb_note($sformatf(
              "cycle %0d: %0d removals, excess so far %0d",
              now_cycle(),
              fair_departures,
              fair_worst_excess
              ));
  end
  feed_on   = 0;
  feed_gate = 0;
  feed_low  = 3;
  while (u_fabric.pending) @(posedge clk);
  drain_all();
  fair_on = 0;
  fair_report("X, I and J");
  if (fair_violations != 0)
    tb_miss("fairness bound broken", $sformatf(
            "%0d times, largest excess %0d", fair_violations, fair_worst_excess));
  finish_test();
endtask

// 64-byte enqueues every two cycles against a MAC at 148.8 Mpps, buffer full
task automatic test_rate_pushout();  /*verilator no_inline_task*/
  int unsigned flow;
  int unsigned flow_total;
  longint window;
  longint start_cycle;
  int unsigned start_enq;
  int unsigned start_tx;
  int unsigned start_push;
  int unsigned start_full;
  int unsigned enq_taken;
  int unsigned tx_taken;
  int unsigned pushouts;
  int unsigned low_occupancy;
  int unsigned last_slot;
  real enq_rate;
  real tx_rate;
  wait_init();
  write_ok(ADDR_CTRL, 1);
  for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
    class_shift[c] = 12 + $urandom % 8;
    write_ok(ADDR_BUCKET_SHIFT + 18'(8 * c), class_shift[c]);
    write_ok(ADDR_DELAY_BOUND + 18'(8 * c), $urandom % 4000);
  end
  flow_total = 4 * NUM_CLASSES;
  for (int unsigned i = 0; i < flow_total; i++) begin
    flow = fresh_flow();
    write_ok(ADDR_FLOW + 18'(4 * flow), flow_word(
             1, i % NUM_CLASSES, draw_weight(weight_limit(class_shift[i%NUM_CLASSES]), 0)));
    u_fabric.flows.push_back(flow);
    u_fabric.shares.push_back(1 + $urandom % 4);
  end
  u_fabric.length_mode = 1;
  u_fabric.fixed_length = 64;
  u_fabric.load_percent = 1000;
  u_fabric.burst_mean = 2;
  u_mac.paced = 1;
  u_mac.stall_permille = 0;
  u_bufmgr.busy_permille = 0;

  // Fill the buffer behind a held MAC
  u_mac.hold = 1;
  u_fabric.running = 1;
  while (u_scoreboard.model.stat_full == 0) begin
    wait_cycles(1000);
    if (now_cycle() % 10000 < 1000)
      tb_note($sformatf(
              "cycle %0d: filling, occupancy %0d", now_cycle(), u_scoreboard.model.occupancy));
  end
  u_mac.hold = 0;
  wait_cycles(2000);
  tb_note(
      $sformatf(
      "cycle %0d: buffer full (occupancy %0d), measuring", now_cycle(), u_scoreboard.model.occupancy
      ));

  // Count transfers over the window
  window = 100000;
  if (run_cycles != 0) window = run_cycles;
  start_cycle = now_cycle();
  start_enq = u_scoreboard.enq_count;
  start_tx = u_scoreboard.tx_count;
  start_push = u_scoreboard.reason_count[0] + u_scoreboard.reason_count[1];
  start_full = u_scoreboard.model.stat_full;
  low_occupancy = NUM_CELLS;
  last_slot = u_scoreboard.model.slot;
  while (now_cycle() < start_cycle + window) begin
    @(negedge clk);
    if (u_scoreboard.model.slot != last_slot) begin
      last_slot = u_scoreboard.model.slot;
      if (u_scoreboard.model.occupancy < low_occupancy)
        low_occupancy = u_scoreboard.model.occupancy;
    end
  end
  enq_taken = u_scoreboard.enq_count - start_enq;
  tx_taken  = u_scoreboard.tx_count - start_tx;
  pushouts  = u_scoreboard.reason_count[0] + u_scoreboard.reason_count[1] - start_push;
  enq_rate  = real'(enq_taken) / real'(window);
  tx_rate   = real'(tx_taken) / real'(window);
  $display("rate: %0d enqueues in %0d cycles, %.5f per cycle (one every %.4f cycles)", enq_taken,
           window, enq_rate, real'(window) / real'(enq_taken));
  $display("rate: %0d departures in %0d cycles, %.5f per cycle (one every %.4f cycles, %.2f Mpps)",
           tx_taken, window, tx_rate, real'(window) / real'(tx_taken), tx_rate * 384.0);
  $display("rate: %0d pushouts (%0d full), lowest occupancy %0d, full mark %0d", pushouts,
           u_scoreboard.model.stat_full - start_full, low_occupancy, NUM_CELLS - 72);
  $display("rate: %0d slots with a class held after a pushout that passed a new flow",
           u_scoreboard.model.stat_hold);
  u_fabric.running = 0;
  if (pushouts == 0) tb_fail($sformatf("cycle=%0d no pushout in the window", now_cycle()));
  if (enq_taken * 2 < window)
    tb_fail($sformatf(
            "cycle=%0d enqueue rate expected one every 2 cycles seen %0d in %0d",
            now_cycle(),
            enq_taken,
            window
            ));

  // 148.8 Mpps at 384 MHz is 0.3875 departures per cycle
  if (longint'(tx_taken) * 3840 < window * 1488)
    tb_fail(
        $sformatf(
        "cycle=%0d departure rate expected 148.8 Mpps seen %.2f Mpps", now_cycle(), tx_rate * 384.0
        ));
  finish_test();
endtask

// A class empties by departure and a new flow arrives at gaps around that slot
task automatic test_restart_arrival();  /*verilator no_inline_task*/
  int unsigned flow_a;
  int unsigned flow_b;
  int unsigned flow_c;
  int unsigned gap;
  wait_init();
  write_ok(ADDR_CTRL, 1);
  write_ok(ADDR_BUCKET_SHIFT, 14);
  flow_a = fresh_flow();
  flow_b = fresh_flow();
  flow_c = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * flow_a), flow_word(1, 0, 300));
  write_ok(ADDR_FLOW + 18'(4 * flow_b), flow_word(1, 0, 517));
  write_ok(ADDR_FLOW + 18'(4 * flow_c), flow_word(1, 0, 256));
  u_mac.paced = 0;
  u_mac.hold  = 0;

  // A alone, then B after a gap; sometimes C refills within the bucket
  for (int unsigned round = 0; round < 48; round++) begin
    gap = round % 12;
    u_fabric.send_any(flow_a, 64 + $urandom % 300);
    repeat (gap) @(posedge clk);
    u_fabric.send_any(flow_b, 64 + $urandom % 300);
    if (round % 3 == 2) u_fabric.send_any(flow_c, 64);
    wait_cycles(40 + $urandom % 3);
  end
  tb_note($sformatf(
          "cycle %0d: %0d admissions into a class restarted by a departure in the same slot, %s",
          now_cycle(),
          u_scoreboard.model.stat_restart_admit,
          $sformatf(
              "%0d departures that left only a flow not yet visible",
              u_scoreboard.model.stat_depart_hidden
          )
          ));
  if (u_scoreboard.model.stat_restart_admit == 0)
    tb_fail("no admission met a restart of its class in one slot");
  if (u_scoreboard.model.stat_depart_hidden == 0)
    tb_fail("no departure left only a flow that is not yet visible");
  finish_test();
endtask

// Full discard due in the slot that admits the first packet of an empty class
task automatic test_empty_class_discard();  /*verilator no_inline_task*/
  int unsigned flows[4];
  int unsigned flow_filler;
  int unsigned target;
  int unsigned fill_a;
  int unsigned fill_b;
  int unsigned rounds;
  wait_init();
  write_ok(ADDR_CTRL, 1);
  for (int unsigned c = 0; c < 4; c++) begin
    flows[c] = fresh_flow();
    write_ok(ADDR_FLOW + 18'(4 * flows[c]), flow_word(1, c, 256 + 64 * c));
  end
  flow_filler = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * flow_filler), flow_word(1, NUM_CLASSES - 1, 256));
  rounds = 12;

  // Fill to the mark with two classes, then send into a third that is empty
  for (int unsigned round = 0; round < rounds; round++) begin
    target = round % 4;
    fill_a = (target + 1 + round / 4) % 4;
    fill_b = (target + 2 + round / 4) % 4;
    if (fill_b == target) fill_b = (fill_b + 1) % 4;
    use_tx_credits(flow_filler);
    fill_to(corner_full_mark, flows[fill_a], flows[fill_b]);
    wait_cycles(40);
    if (u_scoreboard.model.class_packets[target] != 0)
      tb_fail($sformatf("cycle=%0d class %0d is not empty", now_cycle(), target));
    u_fabric.send_any(flows[target], 64 + $urandom % 192);
    wait_cycles(60);
    tb_note($sformatf(
            "cycle %0d: round %0d into class %0d over classes %0d and %0d, %0d fallbacks so far",
            now_cycle(),
            round,
            target,
            fill_a,
            fill_b,
            u_scoreboard.model.stat_fallback
            ));
    drain_all();
  end
  tb_note($sformatf(
          "%0d slots admitted into an empty class with a discard due",
          u_scoreboard.model.stat_empty_admit_discard
          ));
  if (u_scoreboard.model.stat_empty_admit_discard != rounds)
    tb_fail($sformatf(
            "expected %0d slots that admit into an empty class with a discard due, seen %0d",
            rounds,
            u_scoreboard.model.stat_empty_admit_discard
            ));
  finish_test();
endtask

// A pushout empties a class while a new flow of the class arrives around it
task automatic test_pushout_restart();  /*verilator no_inline_task*/
  int unsigned flow_a;
  int unsigned flow_b;
  int unsigned flow_high_a;
  int unsigned flow_high_b;
  int unsigned flow_filler;
  int unsigned gap;
  wait_init();
  write_ok(ADDR_CTRL, 1);
  write_ok(ADDR_BUCKET_SHIFT, 16);
  flow_a = fresh_flow();
  flow_b = fresh_flow();
  flow_high_a = fresh_flow();
  flow_high_b = fresh_flow();
  flow_filler = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * flow_a), flow_word(1, 0, 700));
  write_ok(ADDR_FLOW + 18'(4 * flow_b), flow_word(1, 0, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_high_a), flow_word(1, 1, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_high_b), flow_word(1, 1, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_filler), flow_word(1, NUM_CLASSES - 1, 256));

  // A alone in class 0 at the mark, then one cell over it and B around that slot
  for (int unsigned round = 0; round < 24; round++) begin
    gap = (round / 4) % 6;
    use_tx_credits(flow_filler);
    u_fabric.send_any(flow_a, 64);
    fill_to(corner_full_mark, flow_high_a, flow_high_b);
    wait_cycles(40);
    if ((round / 2) % 2 == 0) begin
      u_fabric.send_any(flow_high_a, 64);
      repeat (gap) @(posedge clk);
      u_fabric.send_any(flow_b, 64);
    end else begin
      u_fabric.send_any(flow_b, 64);
      repeat (gap) @(posedge clk);
      u_fabric.send_any(flow_high_a, 64);
    end
    wait_cycles(60);
    drain_all();
  end
  tb_note($sformatf(
          "cycle %0d: %0d pushouts restarted their class, %0d admissions in the next slot, %s",
          now_cycle(),
          u_scoreboard.model.stat_pushout_restart,
          u_scoreboard.model.stat_restart_then_admit,
          $sformatf(
              "%0d pushouts left only a flow not yet visible",
              u_scoreboard.model.stat_pushout_hidden
          )
          ));
  if (u_scoreboard.model.stat_pushout_restart == 0 ||
      u_scoreboard.model.stat_restart_then_admit == 0 || u_scoreboard.model.stat_pushout_hidden == 0)
    tb_fail("a pushout never met a restart or a flow that is not yet visible");
  finish_test();
endtask

// Removals of a lone flow with its buffer above the mark and a briefly stalled MAC
task automatic test_lone_flow_pushout();  /*verilator no_inline_task*/
  int unsigned flow;
  int unsigned seen_tx;
  int unsigned seen_disc;
  longint event_slot[3];
  int unsigned event_kind[3];
  int unsigned between;
  int unsigned start_tx;
  int unsigned start_disc;
  int unsigned start_slot;
  int unsigned removals;
  int unsigned slots;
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
  u_mac.paced = 1;
  u_mac.stall_permille = 0;

  // Fill the buffer above the mark behind a held MAC
  u_mac.hold = 1;
  u_fabric.running = 1;
  while (u_scoreboard.model.stat_full == 0) wait_cycles(100);
  tb_note($sformatf("cycle %0d: buffer above the mark", now_cycle()));

  // A MAC at 148.8 Mpps with brief stalls leaves slots to pushouts
  u_mac.hold = 0;
  u_mac.stall_permille = 20;
  u_mac.max_stall = 8;
  seen_tx = u_scoreboard.model.tx_decided;
  seen_disc = u_scoreboard.model.disc_decided;
  start_tx = seen_tx;
  start_disc = seen_disc;
  start_slot = u_scoreboard.model.slot;
  between = 0;
  for (int i = 0; i < 3; i++) begin
    event_slot[i] = -10;
    event_kind[i] = 0;
  end
  while (u_scoreboard.model.slot - start_slot < 10000) begin
    @(negedge clk);
    if (u_scoreboard.model.tx_decided != seen_tx || u_scoreboard.model.disc_decided != seen_disc)
    begin
      event_slot[0] = event_slot[1];
      event_kind[0] = event_kind[1];
      event_slot[1] = event_slot[2];
      event_kind[1] = event_kind[2];
      event_slot[2] = u_scoreboard.model.slot - 1;
      event_kind[2] = (u_scoreboard.model.tx_decided != seen_tx) ? 1 : 2;
      seen_tx = u_scoreboard.model.tx_decided;
      seen_disc = u_scoreboard.model.disc_decided;
      if (event_kind[0] == 1 && event_kind[1] == 2 && event_kind[2] == 1 &&
          event_slot[1] == event_slot[0] + 1 && event_slot[2] == event_slot[1] + 1)
        between++;
    end
  end
  removals = u_scoreboard.model.tx_decided - start_tx + u_scoreboard.model.disc_decided - start_disc;
  slots = u_scoreboard.model.slot - start_slot;
  rate = real'(removals) / real'(slots);
  $display("rate: %0d removals (%0d departures, %0d pushouts) in %0d slots, %.4f per slot",
           removals, u_scoreboard.model.tx_decided - start_tx,
           u_scoreboard.model.disc_decided - start_disc, slots, rate);
  $display("rate: %0d pushouts between two departures in consecutive slots", between);
  u_fabric.running = 0;
  if (between == 0) tb_fail("no pushout fell between two departures of the lone flow");
  finish_test();
endtask

task automatic run_sched_test(string name);  /*verilator no_inline_task*/
  case (name)
    "fairness": test_fairness();
    "fairness_bucket_order": test_fairness_bucket_order();
    "rate_pushout": test_rate_pushout();
    "restart_arrival": test_restart_arrival();
    "empty_class_discard": test_empty_class_discard();
    "pushout_restart": test_pushout_restart();
    "lone_flow_pushout": test_lone_flow_pushout();
    default: run_calendar_test(name);
  endcase
endtask

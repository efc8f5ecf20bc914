// Slushy-QM stamp order, EDD key and refused-write tests

// MAC patterns driven from the falling edge
localparam int unsigned ORDER_MAC_DIRECT = 0;
localparam int unsigned ORDER_MAC_RANDOM = 1;
localparam int unsigned ORDER_MAC_BURSTS = 2;

// Refused writes of refused_class_pv
localparam int unsigned REFUSE_CLASS_2 = 0;
localparam int unsigned REFUSE_CLASS_1 = 1;
localparam int unsigned REFUSE_DISABLE = 2;
localparam int unsigned REFUSE_WEIGHT_ZERO = 3;
localparam int unsigned REFUSE_STEP = 4;
localparam int unsigned REFUSE_STROBE = 5;

// MAC pattern state
int unsigned order_mac_mode = ORDER_MAC_DIRECT;
int unsigned order_ready_permille = 1000;
int unsigned order_on_cycles = 40;
int unsigned order_off_cycles = 40;
bit order_burst_random = 0;
bit order_burst_on = 0;
int unsigned order_burst_left = 0;

// List re-entry monitor of one class over a window of the first entries
localparam int unsigned REENTRY_DEPTH = 8;
bit reentry_watch = 0;
int unsigned reentry_class = 0;
longint reentry_slot = -1;
int reentry_filled[int];
bit reentry_stale[int];
bit reentry_held[int];
bit reentry_dropped[int];
int reentry_window[$];
int unsigned reentry_stale_count = 0;
int unsigned reentry_drop_count = 0;
int unsigned reentry_search_count = 0;

function automatic longint order_slot_start(longint slot);
  return longint'(INIT_CYCLES) + 2 * slot;
endfunction

function automatic longint order_slot_now();
  return (now_cycle() - longint'(INIT_CYCLES)) / 2;
endfunction

// Wait for the middle of a cycle that is still ahead
task automatic order_wait_cycle(longint cycle, string what);
  @(negedge clk);
  if (now_cycle() > cycle)
    tb_fail($sformatf("cycle=%0d %s planned for cycle %0d, already passed", now_cycle(), what, cycle
            ));
  while (now_cycle() < cycle) @(negedge clk);
endtask

// Transfer one descriptor in a given cycle and check that it took that cycle
task automatic order_send_at(longint cycle, int unsigned flow, int unsigned length, string what);
  order_wait_cycle(cycle - 1, what);
  u_fabric.send_any(flow, length);
  @(negedge clk);
  if (u_scoreboard.last_enqueue != cycle)
    tb_fail($sformatf(
            "cycle=%0d %s transferred in cycle %0d, planned %0d",
            now_cycle(),
            what,
            u_scoreboard.last_enqueue,
            cycle
            ));
endtask

// Drive the MAC ready at random or in bursts
function automatic int unsigned order_burst_length(int unsigned mean);
  if (!order_burst_random || mean <= 1) return mean;
  return 1 + $urandom % (2 * mean - 1);
endfunction

always @(negedge clk) begin
  if (rst_n) begin
    case (order_mac_mode)
      ORDER_MAC_RANDOM: u_mac.hold = ($urandom % 1000) >= order_ready_permille;
      ORDER_MAC_BURSTS: begin
        if (order_burst_left == 0) begin
          order_burst_on = !order_burst_on;
          order_burst_left =
              order_burst_length(order_burst_on ? order_on_cycles : order_off_cycles);
        end
        order_burst_left--;
        u_mac.hold = !order_burst_on;
      end
      default: ;
    endcase
  end
end

// Place of a list in the calendar order of its class
function automatic int reentry_rank(int key);
  int place;
  bit zone;
  place = key % int'(4 * BUCKETS_PER_ZONE);
  zone  = place >= int'(2 * BUCKETS_PER_ZONE);
  return ((zone != u_scoreboard.model.zone_cur[reentry_class]) ? int'(2 * BUCKETS_PER_ZONE) : 0) +
      place % int'(2 * BUCKETS_PER_ZONE);
endfunction

// Lists of the first HEAD_WINDOW_DEPTH flows of the class in calendar order,
// flows that are not yet visible included
function automatic void reentry_scan();
  int base;
  int key;
  int flow;
  reentry_window.delete();
  for (int pass = 0; pass < 2; pass++) begin
    base = int'(reentry_class * 4 * BUCKETS_PER_ZONE) +
        ((u_scoreboard.model.zone_cur[reentry_class] ^ pass[0]) ? int'(2 * BUCKETS_PER_ZONE) : 0);
    key = u_scoreboard.model.first_key_from(base);
    while (key >= 0 && key < base + int'(2 * BUCKETS_PER_ZONE) && reentry_window.size() < REENTRY_DEPTH) begin
      flow = u_scoreboard.model.bucket_first[key];
      while (flow >= 0 && reentry_window.size() < REENTRY_DEPTH) begin
        reentry_window.push_back(key);
        flow = (u_scoreboard.model.bucket_last[key] == flow) ? -1 :
            u_scoreboard.model.bucket_link[flow];
      end
      key = u_scoreboard.model.first_key_from(key + 1);
    end
  end
endfunction

// Follow each list of the class once per slot. A list is stale once its first
// flow differs from the one that it had when it was filled from empty, held
// while some of its flows are among the first eight of the class, dropped when
// none of them are and all eight lie ahead of it, and reached again when one
// of its flows is among them after a drop.
always @(negedge clk) begin
  int key;
  int low;
  int high;
  int gone[$];
  bit in_window;
  if (rst_n && reentry_watch && longint'(u_scoreboard.model.slot) != reentry_slot) begin
    reentry_slot = u_scoreboard.model.slot;
    reentry_scan();

    // Forget lists that have emptied
    gone.delete();
    foreach (reentry_filled[k]) if (!u_scoreboard.model.bucket_first.exists(k)) gone.push_back(k);
    foreach (gone[i]) begin
      reentry_filled.delete(gone[i]);
      reentry_stale.delete(gone[i]);
      reentry_held.delete(gone[i]);
      reentry_dropped.delete(gone[i]);
    end

    // Step through the lists of the class
    low  = int'(reentry_class * 4 * BUCKETS_PER_ZONE);
    high = low + int'(4 * BUCKETS_PER_ZONE);
    key  = u_scoreboard.model.first_key_from(low);
    while (key >= 0 && key < high) begin
      if (!reentry_filled.exists(key)) begin
        reentry_filled[key] = u_scoreboard.model.bucket_first[key];
        reentry_stale[key] = 0;
        reentry_held[key] = 0;
        reentry_dropped[key] = 0;
      end
      if (u_scoreboard.model.bucket_first[key] != reentry_filled[key] && !reentry_stale[key]) begin
        reentry_stale[key] = 1;
        reentry_stale_count++;
      end
      if (reentry_stale[key]) begin
        in_window = 0;
        foreach (reentry_window[i]) if (reentry_window[i] == key) in_window = 1;
        if (in_window) begin
          if (reentry_dropped[key]) begin
            reentry_search_count++;
            tb_note($sformatf("slot %0d: list %0d reached again after a drop", reentry_slot, key));
          end
          reentry_dropped[key] = 0;
          reentry_held[key] = 1;
        end else if (reentry_held[key] && reentry_window.size() == REENTRY_DEPTH && reentry_rank(
                reentry_window[REENTRY_DEPTH-1]
            ) < reentry_rank(
                key
            )) begin
          reentry_held[key] = 0;
          reentry_dropped[key] = 1;
          reentry_drop_count++;
          tb_note($sformatf("slot %0d: list %0d dropped from the first eight", reentry_slot, key));
        end
      end
      key = u_scoreboard.model.first_key_from(key + 1);
    end
  end
end

// Traffic of 26 flows in one class with the MAC ready in bursts. The weights
// and the warm-up are those that once left a bucket first naming a flow that
// had left its list, when flows not yet visible were passed over.
task automatic test_list_reentry();  /*verilator no_inline_task*/
  int unsigned class_id;
  int unsigned weights[26] = '{
      1024,
      27590,
      1024,
      2543,
      1024,
      12520,
      1024,
      43785,
      1024,
      25157,
      1024,
      20319,
      1024,
      1793,
      1024,
      49532,
      1024,
      11568,
      1024,
      1596,
      146,
      12124,
      362,
      20170,
      161,
      3687
  };
  wait_init();
  write_ok(ADDR_CTRL, 1);
  class_id = (NUM_CLASSES > 4) ? 4 : 2;
  write_ok(ADDR_BUCKET_SHIFT + 18'(8 * class_id), 20);
  for (int unsigned i = 0; i < 26; i++) begin
    flow_used[200+i] = 1;
    write_ok(ADDR_FLOW + 18'(4 * (200 + i)), flow_word(1, class_id, weights[i]));
    u_fabric.flows.push_back(200 + i);
    u_fabric.shares.push_back(1);
  end
  tb_note($sformatf("flows 200 to 225 in class %0d, bucket shift 20", class_id));
  reentry_class = class_id;
  reentry_watch = 1;
  u_fabric.load_percent = 400;

  // Two packets of each of flows 200 to 219 behind a stalled MAC
  u_mac.paced = 0;
  u_mac.stall_permille = 0;
  u_mac.hold = 1;
  for (int unsigned round = 0; round < 2; round++)
    for (int unsigned i = 0; i < 20; i++) u_fabric.send_any(200 + i, 64);
  wait_cycles(20);
  tb_note($sformatf(
          "cycle %0d: %0d packets buffered, MAC in bursts from now",
          now_cycle(),
          u_scoreboard.model.buffered_packets()
          ));

  // 64-byte packets every two cycles over the 26 flows, MAC on 30 and off 60 cycles on average
  u_fabric.length_mode = 1;
  u_fabric.fixed_length = 64;
  u_fabric.burst_mean = 1;
  order_burst_random = 1;
  order_on_cycles = 30;
  order_off_cycles = 60;
  order_mac_mode = ORDER_MAC_BURSTS;
  run_traffic(packets);
  order_mac_mode = ORDER_MAC_DIRECT;
  reentry_watch  = 0;
  tb_note($sformatf(
          "%0d lists lost their first flow while keeping others, %0d of them lost %s, %0d %s",
          reentry_stale_count,
          reentry_drop_count,
          "every entry among the first eight to entries ahead",
          reentry_search_count,
          "were reached again"
          ));
  finish_test();
endtask

// H is admitted alone in slot k, Y in k + 1 and Z in k + 2. H leaves in slot
// k + 2 and carries V past the stamp of Y, and Y leaves in k + 3 and refills.
// Y must not then take the service that Z is owed.
task automatic test_pending_pass_over();  /*verilator no_inline_task*/
  int unsigned flow_h;
  int unsigned flow_y;
  int unsigned flow_z;
  int unsigned flow_w;
  int unsigned shift;
  int unsigned start_sent;
  longint slot_k;
  longint t0;
  wait_init();
  write_ok(ADDR_CTRL, 1);
  fair_clear();

  // Smallest bucket shift at or above 20 that takes H's weight
  shift = shift_for(256000);
  if (shift < 20) shift = 20;
  write_ok(ADDR_BUCKET_SHIFT, shift);
  flow_h = fresh_flow();
  flow_y = fresh_flow();
  flow_z = fresh_flow();
  flow_w = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * flow_h), flow_word(1, 0, 256000));
  write_ok(ADDR_FLOW + 18'(4 * flow_y), flow_word(1, 0, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_z), flow_word(1, 0, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_w), flow_word(1, 2, 256));
  tb_note($sformatf(
          "H %0d at w 256000, Y %0d and Z %0d at w 256, W %0d in class 2, bucket shift %0d",
          flow_h,
          flow_y,
          flow_z,
          flow_w,
          shift
          ));
  fair_width = longint'(1) << shift;
  fair_watch(flow_h, 256000);
  fair_watch(flow_y, 256);
  fair_watch(flow_z, 256);
  fair_on = 1;

  // Six packets of W leave two transmit credits
  u_fabric.load_percent = 4000;
  u_mac.paced = 0;
  u_mac.stall_permille = 0;
  u_mac.hold = 1;
  for (int i = 0; i < 6; i++) u_fabric.send_any(flow_w, 64);
  wait_cycles(40);
  if (tx_credits_free() != 2)
    tb_fail($sformatf(
            "cycle=%0d %0d transmit credits free, expected 2", now_cycle(), tx_credits_free()));

  // H, Y and Z two cycles apart
  slot_k = order_slot_now() + 10;
  t0 = order_slot_start(slot_k) - ENQ_LATENCY;
  fork
    order_send_at(t0, flow_h, 1500, "H");
    order_send_at(t0 + 2, flow_y, 64, "Y");
    order_send_at(t0 + 4, flow_z, 64, "Z");
  join

  // Y gets a 1518-byte packet every two cycles
  u_fabric.flows.push_back(flow_y);
  u_fabric.shares.push_back(1);
  u_fabric.length_mode = 1;
  u_fabric.fixed_length = 1518;
  start_sent = u_fabric.sent;
  u_fabric.running = 1;
  fork
    begin
      while (u_fabric.sent - start_sent < packets) begin
        wait_cycles(1000);
        tb_note($sformatf(
                "cycle %0d: %0d packets of Y sent, %0d removals checked, excess so far %0d",
                now_cycle(),
                u_fabric.sent - start_sent,
                fair_departures,
                fair_worst_excess
                ));
      end
      u_fabric.quiesce();
    end
    begin
      // Keep the MAC stalled until Y's second packet and Z are both visible,
      // then make it ready with probability 0.4
      order_wait_cycle(order_slot_start(slot_k + 8) - 3, "MAC release");
      order_ready_permille = 400;
      order_mac_mode = ORDER_MAC_RANDOM;
    end
    begin
      // Check the slots before Y's second packet is admitted
      order_wait_cycle(order_slot_start(slot_k + 3) - 1, "check of slots k to k + 2");
      if (u_scoreboard.model.left_slot[flow_h] != slot_k ||
          u_scoreboard.model.left_slot[flow_y] != slot_k + 1 ||
          u_scoreboard.model.left_slot[flow_z] != slot_k + 2 ||
          u_scoreboard.model.removed_slot[flow_h] != slot_k + 2)
        tb_fail($sformatf(
                "H, Y and Z admitted in slots %0d, %0d and %0d and H removed in %0d, planned %0d to %0d",
                u_scoreboard.model.left_slot[flow_h],
                u_scoreboard.model.left_slot[flow_y],
                u_scoreboard.model.left_slot[flow_z],
                u_scoreboard.model.removed_slot[flow_h],
                slot_k,
                slot_k + 2
                ));
      tb_note($sformatf(
              "slot %0d: H admitted; after slot %0d, V %0d, Y stamped %0d and Z %0d",
              slot_k,
              slot_k + 2,
              u_scoreboard.model.vtime[0],
              u_scoreboard.model.finish[flow_y],
              u_scoreboard.model.finish[flow_z]
              ));
    end
  join
  order_mac_mode = ORDER_MAC_DIRECT;
  drain_all();
  fair_on = 0;
  fair_report("H, Y and Z");
  if (u_scoreboard.model.stat_raise == 0) tb_fail("no stamp was raised to V");
  if (fair_violations != 0) tb_miss("fairness bound broken", fair_first_text);
  finish_test();
endtask

// 64 flows of one class arrive in proportion to their rates from the start
task automatic test_fairness_arrival();  /*verilator no_inline_task*/
  longint weights[FAIR_FLOWS];
  int unsigned flows[FAIR_FLOWS];
  int unsigned flow_filler;
  int unsigned shift;
  int unsigned phase_cycles;
  int unsigned value;
  wait_init();
  write_ok(ADDR_CTRL, 1);
  fair_clear();
  phase_cycles = 20000;
  if ($value$plusargs("phase_cycles=%d", value)) phase_cycles = value;

  // Weights 256 x 1000^(i/63) and the smallest bucket shift that the largest allows
  for (int i = 0; i < FAIR_FLOWS; i++)
    weights[i] = longint'(256.0 * (1000.0 ** (real'(i) / real'(FAIR_FLOWS - 1))) + 0.5);
  shift = shift_for(weights[FAIR_FLOWS-1]);
  fair_width = longint'(1) << shift;
  write_ok(ADDR_BUCKET_SHIFT, shift);
  tb_note($sformatf(
          "weights %0d to %0d, bucket shift %0d, width %0d",
          weights[0],
          weights[FAIR_FLOWS-1],
          shift,
          fair_width
          ));
  flow_filler = fresh_flow();
  for (int i = 0; i < FAIR_FLOWS; i++) begin
    flows[i] = fresh_flow();
    write_ok(ADDR_FLOW + 18'(4 * flows[i]), flow_word(1, 0, weights[i]));
    fair_watch(flows[i], weights[i]);
    u_fabric.flows.push_back(flows[i]);
    u_fabric.shares.push_back(32'((1024000 + weights[i] / 2) / weights[i]));
  end

  // One descriptor every two cycles of 64 to 1518 bytes, drawn by rate
  fair_on = 1;
  u_mac.paced = 0;
  u_mac.stall_permille = 0;
  u_fabric.length_mode = 2;
  u_fabric.min_length = 64;
  u_fabric.max_length = 1518;
  u_fabric.burst_mean = 1;
  u_fabric.load_percent = 4000;
  order_ready_permille = 300;
  order_mac_mode = ORDER_MAC_RANDOM;
  u_fabric.running = 1;
  tb_note($sformatf("cycle %0d: MAC ready with probability 0.3", now_cycle()));
  for (int unsigned i = 0; i < phase_cycles / 1000; i++) begin
    wait_cycles(1000);
    if (i % 5 == 4)
      tb_note($sformatf(
              "cycle %0d: %0d removals, %0d pair checks, excess so far %0d",
              now_cycle(),
              fair_departures,
              fair_checks,
              fair_worst_excess
              ));
  end

  // MAC ready 40 cycles in every 80
  order_burst_random = 0;
  order_on_cycles = 40;
  order_off_cycles = 40;
  order_burst_left = 0;
  order_burst_on = 0;
  order_mac_mode = ORDER_MAC_BURSTS;
  tb_note($sformatf("cycle %0d: MAC ready in bursts of 40 cycles", now_cycle()));
  for (int unsigned i = 0; i < phase_cycles / 1000; i++) begin
    wait_cycles(1000);
    if (i % 5 == 4)
      tb_note($sformatf(
              "cycle %0d: %0d removals, %0d pair checks, excess so far %0d",
              now_cycle(),
              fair_departures,
              fair_checks,
              fair_worst_excess
              ));
  end
  u_fabric.quiesce();
  order_mac_mode = ORDER_MAC_DIRECT;
  drain_all();
  fair_on = 0;
  fair_report("64 flows from their first arrival");
  tb_note($sformatf("%0d stamps raised to V", u_scoreboard.model.stat_raise));
  if (fair_violations != 0) tb_miss("fairness bound broken", fair_first_text);
  finish_test();
endtask

function automatic string refuse_text(int unsigned kind);
  case (kind)
    REFUSE_CLASS_2: return "class 2 with a descriptor waiting";
    REFUSE_CLASS_1: return "class 1 with a descriptor waiting";
    REFUSE_DISABLE: return "disable with a descriptor waiting";
    REFUSE_WEIGHT_ZERO: return "class 2 with weight zero";
    REFUSE_STEP: return "class 2 with a step above the zone";
    default: return "class 2 with a strobe low";
  endcase
endfunction

// A empties with Fp = 320,000 ahead of B's packets at w = 1. A write that would
// clear Pv if accepted is refused, and A's next packet must be stamped from Fp
// into the upper half of bucket 0, behind B's run in the lower half.
task automatic test_refused_class_pv();  /*verilator no_inline_task*/
  int unsigned flow_a;
  int unsigned flow_b;
  int unsigned flow_filler;
  longint slot_a;
  int unsigned kinds[6] = '{
      REFUSE_CLASS_2,
      REFUSE_CLASS_1,
      REFUSE_DISABLE,
      REFUSE_WEIGHT_ZERO,
      REFUSE_STEP,
      REFUSE_STROBE
  };
  int unsigned kind;
  bit waiting;
  longint slot_j;
  longint write_end;
  longint transfer;
  logic [31:0] word;
  logic [31:0] data;
  logic [3:0] strobe;
  bit slverr;
  bit aborted;
  wait_init();
  write_ok(ADDR_CTRL, 1);
  write_ok(ADDR_BUCKET_SHIFT, 20);
  flow_a = fresh_flow();
  flow_b = fresh_flow();
  flow_filler = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * flow_a), flow_word(1, 0, 5000));
  write_ok(ADDR_FLOW + 18'(4 * flow_b), flow_word(1, 0, 1));
  write_ok(ADDR_FLOW + 18'(4 * flow_filler), flow_word(1, 1, 256));
  tb_note($sformatf("A %0d at w 5000, B %0d at w 1, bucket shift 20", flow_a, flow_b));
  u_fabric.flows.push_back(flow_b);
  u_fabric.shares.push_back(1);
  u_fabric.length_mode  = 1;
  u_fabric.fixed_length = 64;
  u_fabric.load_percent = 400;

  foreach (kinds[round]) begin
    kind = kinds[round];
    waiting = kind <= REFUSE_DISABLE;
    tb_note($sformatf("round %0d: refused write of %s", round, refuse_text(kind)));
    if (u_scoreboard.model.class_packets[0] != 0)
      tb_fail($sformatf("cycle=%0d round %0d: class 0 is not empty", now_cycle(), round));

    // A's packet, then B's every two cycles behind a full transmit queue
    use_tx_credits(flow_filler);
    u_fabric.send_any(flow_a, 64);
    u_fabric.running = 1;
    while (u_scoreboard.model.flow_count[flow_a] == 0) @(negedge clk);
    slot_a = u_scoreboard.model.left_slot[flow_a];

    // Eight credits from slot a + 4 on, once B's first stamp has been checked
    // while A was still buffered. A leaves first, and B's packets take V from
    // 64 to 448 below A's finish time of 320,000.
    order_wait_cycle(order_slot_start(slot_a + 4) - 4, "first transmit credit");
    for (int i = 0; i < 8; i++) transmit_one();
    wait_cycles(20);
    if (u_scoreboard.model.flow_count[flow_a] != 0 || !u_scoreboard.model.prev_valid[flow_a] ||
        u_scoreboard.model.prev_finish[flow_a] != 320000 || u_scoreboard.model.vtime[0] != 448 ||
        tx_credits_free() != 0)
      tb_fail($sformatf(
              "cycle=%0d round %0d: A holds %0d packets, Pv %0b, Fp %0d, V %0d, %0d credits free",
              now_cycle(),
              round,
              u_scoreboard.model.flow_count[flow_a],
              u_scoreboard.model.prev_valid[flow_a],
              u_scoreboard.model.prev_finish[flow_a],
              u_scoreboard.model.vtime[0],
              tx_credits_free()
              ));

    // The write completes in S(j) + 1. A's packet transfers in S(j) - 4, so
    // that it waits at the write, or in S(j) + 2 after it.
    slot_j = order_slot_now() + 10;
    write_end = order_slot_start(slot_j) + 1;
    transfer = waiting ? order_slot_start(slot_j) - 4 : order_slot_start(slot_j) + 2;
    case (kind)
      REFUSE_CLASS_1: word = flow_word(1, 1, 5000);
      REFUSE_DISABLE: word = flow_word(0, 0, 5000);
      REFUSE_WEIGHT_ZERO: word = flow_word(1, 2, 0);
      REFUSE_STEP: word = flow_word(1, 2, weight_limit(20) + 1);
      default: word = flow_word(1, 2, 5000);
    endcase
    strobe = (kind == REFUSE_STROBE) ? 4'b0111 : 4'hF;
    order_wait_cycle(transfer - 12, "pause of B");
    u_fabric.quiesce();
    fork
      order_send_at(transfer, flow_a, 64, "A's packet");
      begin
        order_wait_cycle(write_end - 4, "flow-table write");
        u_apb.access(1, ADDR_FLOW + 18'(4 * flow_a), word, strobe, data, slverr, aborted);
      end
    join
    if (u_apb.last_end != write_end)
      tb_fail($sformatf(
              "cycle=%0d round %0d: write completed in cycle %0d, planned %0d",
              now_cycle(),
              round,
              u_apb.last_end,
              write_end
              ));
    if (!slverr)
      tb_fail($sformatf(
              "cycle=%0d round %0d: write of %s accepted", now_cycle(), round, refuse_text(kind)));

    // MAC always ready, B goes on for a while
    u_mac.hold = 0;
    u_fabric.running = 1;
    wait_cycles(100);
    u_fabric.quiesce();
    drain_all();
    tb_note($sformatf(
            "round %0d: A stamped %0d from its previous finish, class 0 drained",
            round,
            u_scoreboard.model.prev_finish[flow_a]
            ));
    if (u_scoreboard.model.prev_finish[flow_a] != 640000)
      tb_fail($sformatf(
              "round %0d: model stamped A %0d, expected 640000 from Fp",
              round,
              u_scoreboard.model.prev_finish[flow_a]
              ));
    write_ok(ADDR_STATUS, 2);
  end
  finish_test();
endtask

// The slow flow's packet is due first, but the head of class 0 is the fast
// flow, due after the head of class 2
task automatic test_edd_head_key();  /*verilator no_inline_task*/
  int unsigned flow_slow;
  int unsigned flow_fast;
  int unsigned flow_other;
  int unsigned flow_filler;
  int unsigned shift;
  int unsigned expected[$];
  int unsigned seen[$];
  wait_init();
  write_ok(ADDR_CTRL, 1);
  shift = shift_for(32'h40000);
  write_ok(ADDR_BUCKET_SHIFT, shift);
  write_ok(ADDR_DELAY_BOUND, 1000);
  write_ok(ADDR_DELAY_BOUND + 16, 1000);
  flow_slow   = fresh_flow();
  flow_fast   = fresh_flow();
  flow_other  = fresh_flow();
  flow_filler = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * flow_slow), flow_word(1, 0, 32'h40000));
  write_ok(ADDR_FLOW + 18'(4 * flow_fast), flow_word(1, 0, 16));
  write_ok(ADDR_FLOW + 18'(4 * flow_other), flow_word(1, 2, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_filler), flow_word(1, 1, 256));
  tb_note($sformatf(
          "class 0: slow %0d at w 0x40000, fast %0d at w 16, bucket shift %0d; class 2: %0d at w 256",
          flow_slow,
          flow_fast,
          shift,
          flow_other
          ));

  // Transmit queue full, then 1500 bytes, 64 bytes of class 2 and two of the fast flow
  use_tx_credits(flow_filler);
  u_scoreboard.keep_log = 1;
  u_scoreboard.tx_log.delete();
  u_fabric.send(flow_slow, 1500, 32'hA0000);
  wait_cycles(19);
  u_fabric.send(flow_other, 64, 32'hC0000);
  wait_cycles(19);
  u_fabric.send(flow_fast, 64, 32'hB0000);
  u_fabric.send(flow_fast, 64, 32'hB0001);
  wait_cycles(40);
  tb_note($sformatf(
          "cycle %0d: head due times of class 0 %0d and class 2 %0d",
          now_cycle(),
          u_scoreboard.model.head_due(
              0
          ),
          u_scoreboard.model.head_due(
              2
          )
          ));
  u_mac.hold = 0;
  while (u_scoreboard.tx_log.size() < 12) @(posedge clk);
  expected = {32'hC0000, 32'hB0000, 32'hB0001, 32'hA0000};
  seen = u_scoreboard.tx_log[8:11];
  tb_note({"order:", handle_list(seen)});
  if (seen != expected)
    tb_fail({"class 2's head must leave before the fast flow's packets, order", handle_list(seen)});
  u_scoreboard.keep_log = 0;
  finish_test();
endtask

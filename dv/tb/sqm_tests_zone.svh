// Slushy-QM zone hold tests

localparam int unsigned ZONE_DEPART_SAME = 0;
localparam int unsigned ZONE_DEPART_GAP = 1;
localparam int unsigned ZONE_PUSHOUT_ADMIT = 2;
localparam int unsigned ZONE_PUSHOUT_LATE = 3;
localparam int unsigned ZONE_PUSHOUT_NEXT = 4;
localparam int unsigned ZONE_THRESHOLD = 5;
localparam int unsigned ZONE_EARLY = 6;
localparam int unsigned ZONE_BUSY = 7;
localparam int unsigned ZONE_VICTIM = 8;

function automatic string zone_variant_name(int unsigned variant);
  case (variant)
    ZONE_DEPART_SAME: return "departure, S admitted in the slot of A";
    ZONE_DEPART_GAP: return "departure, S admitted after A";
    ZONE_PUSHOUT_ADMIT: return "full pushout in the admitting slot";
    ZONE_PUSHOUT_LATE: return "full pushout in the admitting slot after a refill";
    ZONE_PUSHOUT_NEXT: return "full pushout in the slot after the admission";
    ZONE_THRESHOLD: return "threshold discard in the admitting slot";
    ZONE_VICTIM: return "full pushout in the admitting slot with a second low class";
    ZONE_EARLY: return "S admitted before A leaves, held only after A in that slot";
    default: return "no hold, Y leaves before S is admitted";
  endcase
endfunction

function automatic longint slot_start(longint slot);
  return longint'(INIT_CYCLES) + 2 * slot;
endfunction

function automatic longint slot_now();
  return (now_cycle() - longint'(INIT_CYCLES)) / 2;
endfunction

// Wait for the middle of a cycle that is still ahead. Start from a falling
// edge, because a task that returns on a rising edge can run before the
// scoreboard has counted that edge.
task automatic wait_until_cycle(longint cycle, string what);
  @(negedge clk);
  if (now_cycle() > cycle)
    tb_fail($sformatf("cycle=%0d %s planned for cycle %0d, already passed", now_cycle(), what, cycle
            ));
  while (now_cycle() < cycle) @(negedge clk);
endtask

// Open one ready cycle so that exactly one transmit credit is usable from a slot
task automatic credit_at(longint slot);
  wait_until_cycle(slot_start(slot) - 3, "transmit credit");
  u_mac.hold = 0;
  @(negedge clk);
  u_mac.hold = 1;
endtask

task automatic discard_credit_at(longint slot);
  wait_until_cycle(slot_start(slot) - 3, "discard credit");
  u_bufmgr.hold = 0;
  @(negedge clk);
  u_bufmgr.hold = 1;
endtask

task automatic mac_ready_from(longint slot);
  wait_until_cycle(slot_start(slot) - 3, "MAC release");
  u_mac.hold = 0;
endtask

// Transfer a descriptor in the last cycle that still reaches a slot
task automatic send_for_slot(longint slot, int unsigned flow, int unsigned length);
  wait_until_cycle(slot_start(slot) - ENQ_LATENCY - 1, "enqueue");
  u_fabric.send(flow, length, pool.next_free());
endtask

// A flow S is stamped into zone 0 just after A, the last visible flow there,
// leaves, while the only other flow Y waits in zone 1. Each round places A's
// departure in slot k_A and S's admission in slot k_S = k_A + gap.
task automatic test_zone_hold();  /*verilator no_inline_task*/
  int unsigned flow_y;
  int unsigned flow_a;
  int unsigned flow_s;
  int unsigned flow_filler;
  int unsigned flow_high[2];
  int unsigned flow_low;
  int unsigned low_class;
  int unsigned flow_disabled;
  int unsigned high_class;
  int unsigned weight_y;
  int unsigned weight_a;
  longint step_y;
  longint target_a;
  int unsigned variants[12] = '{
      ZONE_DEPART_SAME,
      ZONE_DEPART_GAP,
      ZONE_PUSHOUT_ADMIT,
      ZONE_PUSHOUT_NEXT,
      ZONE_THRESHOLD,
      ZONE_DEPART_GAP,
      ZONE_PUSHOUT_LATE,
      ZONE_EARLY,
      ZONE_BUSY,
      ZONE_DEPART_GAP,
      ZONE_VICTIM,
      ZONE_DEPART_SAME
  };
  int gaps[12] = '{0, 1, 1, 0, 1, 2, 0, -1, 1, 3, 3, 0};
  int unsigned variant;
  int gap;
  longint slot_a;
  longint slot_s;
  int unsigned violations_before;
  int head;
  int unsigned zone_y;

  wait_init();
  write_ok(ADDR_CTRL, 1);
  write_ok(ADDR_TARGET_RATIO, 32'hFFFF);
  fair_clear();

  // Y steps about 879/4096 of a zone per jumbo, and A lands at bucket 4000/4096
  weight_y = 100000 * BUCKETS_PER_ZONE / 4096;
  step_y = 64'd9216 * weight_y;
  target_a = ((longint'(BUCKETS_PER_ZONE) << 20) / 4096) * 4000;
  weight_a = 32'((target_a - 4 * step_y) / 9216 + 1);
  high_class = NUM_CLASSES - 1;
  low_class = 2;

  // Class 1 fillers win EDD over class 0, and class 0 over the high class
  write_ok(ADDR_BUCKET_SHIFT, 20);
  write_ok(ADDR_DELAY_BOUND, 32'h10_0000);
  write_ok(ADDR_DELAY_BOUND + 18'(8 * 1), 0);
  write_ok(ADDR_DELAY_BOUND + 18'(8 * low_class), 32'h2000_0000);
  write_ok(ADDR_DELAY_BOUND + 18'(8 * high_class), 32'h2000_0000);
  flow_y = fresh_flow();
  flow_a = fresh_flow();
  flow_s = fresh_flow();
  flow_filler = fresh_flow();
  flow_high[0] = fresh_flow();
  flow_high[1] = fresh_flow();
  flow_low = fresh_flow();
  flow_disabled = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * flow_y), flow_word(1, 0, weight_y));
  write_ok(ADDR_FLOW + 18'(4 * flow_a), flow_word(1, 0, weight_a));
  write_ok(ADDR_FLOW + 18'(4 * flow_s), flow_word(1, 0, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_filler), flow_word(1, 1, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_high[0]), flow_word(1, high_class, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_high[1]), flow_word(1, high_class, 512));
  write_ok(ADDR_FLOW + 18'(4 * flow_low), flow_word(1, low_class, 256));
  tb_note($sformatf(
          "Y %0d at w %0d (step %0d), A %0d at w %0d, S %0d at w 256, bucket width %0d",
          flow_y,
          weight_y,
          step_y,
          flow_a,
          weight_a,
          flow_s,
          1 << 20
          ));

  // Check fairness within class 0 from each admission on
  fair_width = longint'(1) << 20;
  fair_watch(flow_y, weight_y);
  fair_watch(flow_a, weight_a);
  fair_watch(flow_s, 256);
  fair_on = 1;

  foreach (variants[round]) begin
    variant = variants[round];
    gap = gaps[round];
    tb_note($sformatf("round %0d: %s, gap %0d", round, zone_variant_name(variant), gap));
    violations_before = fair_violations;
    fair_round_text   = "";
    if (u_scoreboard.model.class_packets[0] != 0)
      tb_fail($sformatf("cycle=%0d round %0d: class 0 is not empty", now_cycle(), round));

    // Fill the transmit queue, give the high class two heads, queue Y
    use_tx_credits(flow_filler);
    u_fabric.send_any(flow_high[0], 64 + $urandom % 1400);
    u_fabric.send_any(flow_high[1], 64 + $urandom % 1400);
    if (variant == ZONE_VICTIM) u_fabric.send_any(flow_low, 64);
    for (int i = 0; i < 12; i++) u_fabric.send_any(flow_y, 9216);
    wait_cycles(40);

    // Serve Y1 to Y4, so that Y's head lies in zone 1
    for (int i = 0; i < 4; i++) begin
      transmit_one();
      wait_cycles(12);
    end
    if (u_scoreboard.model.flow_count[flow_y] != 8)
      tb_fail($sformatf(
              "cycle=%0d round %0d: Y holds %0d packets after four departures",
              now_cycle(),
              round,
              u_scoreboard.model.flow_count[flow_y]
              ));

    // Push Y1 to Y4 out of the transmit queue behind class 1 fillers
    for (int i = 0; i < 8; i++) u_fabric.send_any(flow_filler, 64);
    wait_cycles(20);
    for (int i = 0; i < 8; i++) begin
      transmit_one();
      wait_cycles(6);
    end
    foreach (u_scoreboard.model.tx_expected[i])
    if (u_scoreboard.model.tx_expected[i].flow != 14'(flow_filler))
      tb_fail($sformatf(
              "cycle=%0d round %0d: %s still waits for the MAC",
              now_cycle(),
              round,
              entry_text(
                  u_scoreboard.model.tx_expected[i]
              )
              ));

    // A is stamped from Y4's finish into bucket 4000 of zone 0
    u_fabric.send_any(flow_a, 9216);
    wait_cycles(20);
    head   = u_scoreboard.model.head_flow(0);
    zone_y = u_scoreboard.model.zone_of(0, u_scoreboard.model.finish[flow_y]);
    if (head != int'(flow_a) || zone_y == 32'(u_scoreboard.model.zone_cur[0]))
      tb_fail($sformatf(
              "cycle=%0d round %0d: A is not the head with Y in the other zone", now_cycle(), round
              ));

    // Bring the buffer to the level that each pushout needs
    case (variant)
      ZONE_PUSHOUT_ADMIT, ZONE_VICTIM: fill_to(corner_full_mark, flow_high[0], flow_high[1]);
      ZONE_PUSHOUT_NEXT: begin
        u_bufmgr.hold = 1;
        while (disc_credits_free() != 0) begin
          u_fabric.send_any(flow_disabled, 64);
          wait_cycles(20);
        end
        fill_to(corner_full_mark + 36, flow_high[0], flow_high[1]);
      end
      ZONE_THRESHOLD: write_ok(ADDR_THRESHOLD, 0);
      default: ;
    endcase
    wait_cycles(20);

    // Place A's departure, S's admission and the credits around them
    slot_a = slot_now() + 12;
    slot_s = slot_a + gap;
    case (variant)
      ZONE_DEPART_SAME, ZONE_EARLY, ZONE_BUSY:
      fork
        mac_ready_from(slot_a);
        send_for_slot(slot_s, flow_s, 64);
      join
      // A high-class jumbo admitted in A's slot takes back the 36 cells that A
      // frees, so that S lands one cell above the full mark
      ZONE_PUSHOUT_ADMIT, ZONE_VICTIM:
      fork
        begin
          credit_at(slot_a);
          mac_ready_from(slot_s + 2);
        end
        send_for_slot(slot_a, flow_high[0], 9216);
        send_for_slot(slot_s, flow_s, 64);
      join
      ZONE_PUSHOUT_LATE: begin
        credit_at(slot_a);
        wait_cycles(8);
        fill_to(corner_full_mark, flow_high[0], flow_high[1]);
        u_fabric.send_any(flow_s, 64);
        while (u_scoreboard.model.left_slot[flow_s] <= slot_a) @(negedge clk);
        slot_s = u_scoreboard.model.left_slot[flow_s];
        gap = int'(slot_s - slot_a);
        mac_ready_from(slot_s + 2);
      end
      ZONE_PUSHOUT_NEXT:
      fork
        begin
          credit_at(slot_a);
          mac_ready_from(slot_s + 2);
        end
        discard_credit_at(slot_s + 1);
        send_for_slot(slot_s, flow_s, 64);
      join
      default:
      fork
        begin
          credit_at(slot_a);
          mac_ready_from(slot_s + 1);
        end
        send_for_slot(slot_s, flow_s, 64);
      join
    endcase
    wait_until_cycle(slot_start(slot_s + 4), "end of the round");
    if (variant == ZONE_THRESHOLD) write_ok(ADDR_THRESHOLD, NUM_CELLS);
    drain_all();

    // Report a broken fairness bound and go on
    if (fair_violations != violations_before)
      tb_miss("fairness bound broken", $sformatf(
              "round %0d, %0d times, first at %s",
              round,
              fair_violations - violations_before,
              fair_round_text
              ));

    // Check that the round built its case
    if (u_scoreboard.model.removed_slot[flow_a] != slot_a ||
        u_scoreboard.model.left_slot[flow_s] != slot_s)
      tb_fail($sformatf(
              "round %0d: A left in slot %0d and S was admitted in slot %0d, planned %0d and %0d",
              round,
              u_scoreboard.model.removed_slot[flow_a],
              u_scoreboard.model.left_slot[flow_s],
              slot_a,
              slot_s
              ));

    tb_note($sformatf(
            "round %0d: A left in slot %0d, S admitted in %0d and left in %0d, %0d stamps raised so far",
            round,
            slot_a,
            slot_s,
            u_scoreboard.model.removed_slot[flow_s],
            u_scoreboard.model.stat_raise
            ));
  end

  fair_on = 0;
  fair_report("Y, A and S");
  if (u_scoreboard.model.stat_raise == 0) tb_fail("no stamp was raised to V");
  if (u_scoreboard.model.stat_hold == 0) tb_fail("no class was held after a pushout");
  tb_note($sformatf(
          "%0d rounds, %0d stamps raised to V, %0d slots with a held class",
          $size(
              variants
          ),
          u_scoreboard.model.stat_raise,
          u_scoreboard.model.stat_hold
          ));
  finish_test();
endtask

task automatic run_zone_test(string name);
  case (name)
    "zone_hold": test_zone_hold();
    default: run_stamp_test(name);
  endcase
endtask

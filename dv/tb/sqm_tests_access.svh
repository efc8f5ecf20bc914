// Slushy-QM register accesses at slot edges

// Read or write a register so that the access completes in a given cycle
task automatic access_at(longint cycle, bit write, logic [17:0] address, logic [31:0] data_in,
                         output logic [31:0] data_out, output bit slverr);
  wait_until_cycle(cycle - 1, write ? "register write" : "register read");
  if (write) u_apb.write(address, data_in, slverr);
  else u_apb.read(address, data_out, slverr);
  if (u_apb.last_end != cycle)
    tb_fail($sformatf(
            "cycle=%0d access to 0x%05h completed in cycle %0d, planned %0d",
            now_cycle(),
            address,
            u_apb.last_end,
            cycle
            ));
endtask

// Keep the watchdog fed with counter reads until a cycle close to a target
task automatic reads_until(longint cycle);
  logic [31:0] data;
  while (now_cycle() + 2000 < cycle) begin
    read_reg(ADDR_OCCUPANCY, data);
    read_reg(ADDR_DISCARD_COUNT, data);
    wait_cycles(1000);
  end
endtask

function automatic longint signed_count(longint value);
  return longint'(int'(value[31:0]));
endfunction

function automatic string count_text(longint value);
  if (value < 0) return $sformatf("-0x%05h", -value);
  return $sformatf("0x%05h", value);
endfunction

// Push one jumbo over the full mark so that the slot that admits it pushes out a head
task automatic push_over(longint slot, int unsigned flow);
  int unsigned decided;
  decided = u_scoreboard.model.disc_decided;
  order_send_at(slot_start(slot) - 6, flow, 9216, "push over the full mark");
  wait_until_cycle(slot_start(slot) + 1, "pushout check");
  if (u_scoreboard.model.disc_decided != decided + 1 ||
      u_scoreboard.model.disc_expected[$].slot != 32'(slot))
    tb_fail($sformatf("cycle=%0d no pushout in slot %0d", now_cycle(), slot));
endtask

// A DISCARD_COUNT read completes in the slot that loads LW, after CNT was
// brought outside the new -LW..LW, and that slot pushes out a packet. The
// clamped count then differs from the values at the end of both slots.
task automatic test_load_clamp_read();  /*verilator no_inline_task*/
  int unsigned flow_low;
  int unsigned flow_high;
  int unsigned half;
  int unsigned mark;
  int unsigned ratio[2];
  longint load;
  longint push_slot;
  longint read_cycle;
  longint read_offset;
  longint count_before;
  longint count_clamped;
  longint count_after;
  longint weight;
  int unsigned decided;
  int unsigned pushes;
  logic [31:0] data;
  bit slverr;
  longint seen;
  string which;
  string counts;
  string count_now;

  wait_init();
  write_ok(ADDR_CTRL, 1);
  ratio  = '{32'h40, 32'h80};
  pushes = 0;
  write_ok(ADDR_TARGET_RATIO, ratio[0]);
  flow_low  = fresh_flow();
  flow_high = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * flow_low), flow_word(1, 0, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_high), flow_word(1, 1, 256));
  u_mac.paced = 0;
  u_mac.hold  = 1;

  // Use up the transmit credits with four packets of each class
  for (int unsigned i = 0; i < 4; i++) begin
    u_fabric.send_any(flow_low, 64);
    u_fabric.send_any(flow_high, 64);
  end
  wait_cycles(50);
  if (u_scoreboard.model.tx_decided != 8)
    tb_fail($sformatf("%0d departures decided, not 8", u_scoreboard.model.tx_decided));

  // Fill both classes equally up to the full mark, so that LW = TR * 256
  mark = NUM_CELLS - 72;
  half = mark / 2;
  for (int unsigned i = 0; i < half / 36; i++) begin
    u_fabric.send_any(flow_low, 9216);
    u_fabric.send_any(flow_high, 9216);
  end
  if (half % 36 != 0) begin
    u_fabric.send_any(flow_low, 256 * (half % 36));
    u_fabric.send_any(flow_high, 256 * (half % 36));
  end
  wait_cycles(50);
  if (u_scoreboard.model.occupancy != mark || u_scoreboard.model.disc_decided != 0)
    tb_fail($sformatf(
            "fill stopped at %0d cells with %0d discards",
            u_scoreboard.model.occupancy,
            u_scoreboard.model.disc_decided
            ));
  tb_note($sformatf("cycle %0d: occupancy at the full mark, %0d cells", now_cycle(), mark));

  for (int unsigned round = 1; round <= 2; round++) begin
    load = longint'(round) * INTERVAL_SLOTS + LW_LOAD_DELAY;

    // Wait for the interval end that computes the next LW
    reads_until(slot_start(load - LW_LOAD_DELAY));
    wait_until_cycle(slot_start(load - LW_LOAD_DELAY) + 1, "interval end");
    weight = u_scoreboard.model.pending_lw;
    count_now = count_text(u_scoreboard.model.discard_count);
    tb_note($sformatf(
            "round %0d: LW 0x%05h loads in slot %0d, CNT %s", round, weight, load, count_now));

    // Push out heads until CNT lies outside -LW..LW of the load, alternating
    // the classes of the admissions so that both meters stay equal
    push_slot = load - LW_LOAD_DELAY + 6;
    while (u_scoreboard.model.discard_count <= weight &&
           u_scoreboard.model.discard_count >= -weight) begin
      count_now = count_text(u_scoreboard.model.discard_count);
      if (push_slot + 5 > load)
        tb_fail($sformatf("CNT %s still inside -LW..LW before slot %0d", count_now, load));
      push_over(push_slot, (pushes % 2 == 0) ? flow_low : flow_high);
      pushes++;
      count_now = count_text(u_scoreboard.model.discard_count);
      tb_note($sformatf("pushout in slot %0d, CNT %s", push_slot, count_now));
      push_slot += 5;
    end

    // Push out one more head in the load slot and read in its first or second cycle
    decided = u_scoreboard.model.disc_decided;
    order_send_at(slot_start(load) - 6, (pushes % 2 == 0) ? flow_low : flow_high, 9216,
                  "push over in the load slot");
    pushes++;
    wait_until_cycle(slot_start(load) - 2, "count before the load");
    count_before = u_scoreboard.model.discard_count;
    read_cycle   = slot_start(load) + ((round % 2 == 0) ? 1 : 0);
    fork
      access_at(read_cycle, 0, ADDR_DISCARD_COUNT, 0, data, slverr);
      begin
        wait_until_cycle(slot_start(load), "count after the load slot");
        count_after = u_scoreboard.model.discard_count;
        weight = u_scoreboard.model.loss_weight;
      end
    join
    count_clamped = (count_before > weight) ? weight :
        (count_before < -weight) ? -weight : count_before;
    if (u_scoreboard.model.disc_decided != decided + 1)
      tb_fail($sformatf("cycle=%0d no pushout in load slot %0d", now_cycle(), load));
    counts = {
      "before ",
      count_text(count_before),
      ", clamped ",
      count_text(count_clamped),
      ", after ",
      count_text(count_after)
    };
    if (count_clamped == count_before || count_clamped == count_after)
      tb_fail($sformatf("CNT %s: the corner was not reached", counts));
    seen = signed_count(data);
    if (seen == count_before) which = "the end of the slot before";
    else if (seen == count_clamped) which = "the clamped count";
    else if (seen == count_after) which = "the end of the load slot";
    else which = "none of them";
    count_now   = count_text(seen);
    read_offset = read_cycle - slot_start(load);
    tb_note($sformatf(
            "round %0d: read in S(%0d) + %0d returned %s, %s (%s)",
            round,
            load,
            read_offset,
            count_now,
            which,
            counts
            ));

    // Lower the next load while CNT sits below zero
    if (round < 2) write_ok(ADDR_TARGET_RATIO, ratio[round]);
  end
  finish_test();
endtask

// BUCKET_SHIFT writes that complete in each cycle from S(n) - 1 to S(n) + 6,
// where a lone packet enters the empty class in slot n and leaves in slot
// n + 2. A write in slot j is refused when the class held packets after slot
// j - 1, which is after slots n and n + 1 only.
task automatic test_shift_refusal_slot();  /*verilator no_inline_task*/
  int unsigned flow;
  int unsigned class_id;
  int unsigned shift;
  int unsigned accepted;
  int unsigned refused;
  longint slot;
  logic [17:0] address;
  logic [31:0] data;
  bit slverr;
  bit refuse;
  string when;
  string outcome;

  wait_init();
  write_ok(ADDR_CTRL, 1);
  u_mac.paced = 0;
  u_mac.hold = 0;
  accepted = 0;
  refused = 0;

  for (int unsigned pass = 0; pass < 2; pass++) begin
    class_id = (pass == 0) ? 0 : NUM_CLASSES - 1;
    address = ADDR_BUCKET_SHIFT + 18'(8 * class_id);
    shift = 12;
    write_ok(address, shift);
    flow = fresh_flow();
    write_ok(ADDR_FLOW + 18'(4 * flow), flow_word(1, class_id, 256));

    for (int offset = -1; offset <= 6; offset++) begin
      slot = slot_now() + 12;
      order_send_at(slot_start(slot) - 6, flow, 64 + 64 * (offset + 1), "lone packet");
      access_at(slot_start(slot) + offset, 1, address, shift + 1, data, slverr);
      refuse = offset >= 2 && offset <= 5;
      wait_cycles(20);

      // Check the admission and departure slots that the offsets assume
      if (u_scoreboard.model.left_slot[flow] != slot ||
          u_scoreboard.model.removed_slot[flow] != slot + 2)
        tb_fail($sformatf(
                "class %0d: packet admitted in slot %0d and removed in slot %0d, planned %0d and %0d",
                class_id,
                u_scoreboard.model.left_slot[flow],
                u_scoreboard.model.removed_slot[flow],
                slot,
                slot + 2
                ));
      when = (offset < 0) ? $sformatf("S(%0d) - %0d", slot, -offset) :
          $sformatf("S(%0d) + %0d", slot, offset);
      outcome = slverr ? "refused" : "accepted";
      if (slverr != refuse)
        tb_fail($sformatf(
                "class %0d: bucket shift write in %s %s, but the class was %s",
                class_id,
                when,
                outcome,
                refuse ? "busy after the slot before" : "empty after the slot before"
                ));
      tb_note($sformatf("class %0d: write in %s %s", class_id, when, outcome));
      if (slverr) refused++;
      else begin
        accepted++;
        shift++;
      end
      read_reg(address, data);
    end
  end
  write_ok(ADDR_STATUS, 2);
  tb_note($sformatf("%0d writes accepted, %0d refused", accepted, refused));
  finish_test();
endtask

// Reference model directed test

// The test passes whole int values into the model's fields on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

module sqm_model_test;
  import sqm_model_pkg::*;

  localparam int unsigned FLOWS = 1024;
  localparam int unsigned CELLS = 2048;
  localparam int unsigned DELAY_CLASSES = 2;
  localparam int unsigned BUCKETS = 1024;
  localparam int unsigned INIT = 2048;

  localparam int unsigned EV_ENQ = 0;
  localparam int unsigned EV_WRITE = 1;

  typedef struct packed {
    logic [31:0] cycle;
    logic [1:0]  kind;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
  } event_t;

  sqm_model model;
  event_t events[$];
  int unsigned tx_seen[$];
  int unsigned tx_slots[$];
  out_entry_t disc_seen[$];
  int unsigned failures;
  int unsigned mac_open_cycle;
  int unsigned mac_single_takes[$];
  int unsigned disc_open_cycle;
  bit write_refused[$];

  function automatic int unsigned flow_word(bit enable, int unsigned class_id, int unsigned weight);
    return {enable, 3'b0, 3'(class_id), 25'(weight)};
  endfunction

  function automatic void enq(int unsigned cycle, int unsigned flow, int unsigned length,
                              int unsigned handle);
    event_t ev;
    ev.cycle = cycle;
    ev.kind = 2'(EV_ENQ);
    ev.a = flow;
    ev.b = length;
    ev.c = handle;
    events.push_back(ev);
  endfunction

  function automatic void wr(int unsigned cycle, int unsigned address, int unsigned data);
    event_t ev;
    ev.cycle = cycle;
    ev.kind = 2'(EV_WRITE);
    ev.a = address;
    ev.b = data;
    ev.c = 0;
    events.push_back(ev);
  endfunction

  // Run the model over cycles with a MAC and buffer manager that open at set cycles
  function automatic void run(int unsigned cycles);
    model.reset();
    tx_seen.delete();
    tx_slots.delete();
    disc_seen.delete();
    write_refused.delete();
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      foreach (events[i]) begin
        if (events[i].cycle == cycle && events[i].kind == 2'(EV_ENQ))
          model.enqueue(cycle, events[i].a, events[i].b, events[i].c);
      end
      foreach (events[i]) begin
        if (events[i].cycle == cycle && events[i].kind == 2'(EV_WRITE)) begin
          write_refused.push_back(model.apb_write(cycle, events[i].a, events[i].b, 4'hF));
          if (write_refused[$])
            $display(
                "  write 0x%05h = 0x%08h refused in cycle %0d", events[i].a, events[i].b, cycle
            );
        end
      end
      if ((cycle >= mac_open_cycle || cycle inside {mac_single_takes}) &&
          model.tx_expected.size() != 0 &&
          model.next_slot_cycle() - 2 >= longint'(INIT + 2 * model.tx_expected[0].slot + 4)) begin
        tx_seen.push_back(model.tx_expected[0].handle);
        tx_slots.push_back(model.tx_expected[0].slot);
        void'(model.tx_expected.pop_front());
        model.tx_transfer(cycle);
      end
      if (cycle >= disc_open_cycle && model.disc_expected.size() != 0) begin
        disc_seen.push_back(model.disc_expected[0]);
        void'(model.disc_expected.pop_front());
        model.disc_transfer(cycle);
      end
      if (longint'(cycle) + 1 == model.next_slot_cycle()) model.step_slot();
      if (model.error_text != "") begin
        $display("FAIL model self-check: %s", model.error_text);
        failures++;
        model.error_text = "";
      end
    end
  endfunction

  function automatic void expect_tx(string name, int unsigned expected[$]);
    string seen_text;
    string expected_text;
    seen_text = "";
    expected_text = "";
    foreach (tx_seen[i]) seen_text = {seen_text, $sformatf(" %0h", tx_seen[i])};
    foreach (expected[i]) expected_text = {expected_text, $sformatf(" %0h", expected[i])};
    if (tx_seen != expected) begin
      $display("  %s: transmit order mismatch\n    expected%s\n    seen    %s", name,
               expected_text, seen_text);
      failures++;
    end else $display("  %s: transmit order%s", name, seen_text);
  endfunction

  function automatic void expect_disc(string name, int unsigned handles[$], int unsigned reasons[$],
                                      int unsigned classes[$]);
    bit bad;
    bad = disc_seen.size() != handles.size();
    foreach (handles[i]) begin
      if (i < disc_seen.size() && (disc_seen[i].handle != 20'(handles[i]) ||
                                   disc_seen[i].reason != 3'(reasons[i]) ||
                                   disc_seen[i].class_id != 3'(classes[i])))
        bad = 1;
    end
    foreach (disc_seen[i]) $display("    discard %s", entry_text(disc_seen[i]));
    if (bad) begin
      $display("  %s: discard mismatch, expected %0d entries", name, handles.size());
      foreach (handles[i])
      $display(
          "    expected handle=0x%05h reason=%0d class=%0d", handles[i], reasons[i], classes[i]
      );
      failures++;
    end else $display("  %s: %0d discards as expected", name, handles.size());
  endfunction

  function automatic void expect_value(string name, longint seen, longint expected);
    if (seen != expected) begin
      $display("  %s: expected %0d, seen %0d", name, expected, seen);
      failures++;
    end
  endfunction

  // Check whether the model allows a read value
  function automatic void expect_read(string name, int unsigned cycle, int unsigned address,
                                      int unsigned data, bit allowed);
    string expected;
    if (model.apb_read(cycle, address, data, 0, expected) != allowed) begin
      $display("  %s: 0x%08h %s, expected %s", name, data, allowed ? "refused" : "allowed",
               expected);
      failures++;
    end else $display("  %s: 0x%08h %s", name, data, allowed ? "allowed" : "refused");
  endfunction

  // Fill the buffer behind the fillers so that B (flow 3, class 0) crosses the full mark at its
  // admission, with class 1 jumbos of flow 2 and A (flow 1) left to the case
  function automatic void pushout_scene(int unsigned weight_b, int unsigned last_length);
    events.delete();
    wr(10, 32'h4, 1);
    wr(INIT, 32'h10000, flow_word(1, 3, 256));
    wr(INIT + 1, 32'h10004, flow_word(1, 0, 256));
    wr(INIT + 2, 32'h10008, flow_word(1, 1, 256));
    wr(INIT + 3, 32'h1000C, flow_word(1, 0, weight_b));
    fillers(2100);
    for (int unsigned i = 0; i < 54; i++) enq(2202 + 2 * i, 2, 9216, 32'h1000 + i);
    enq(2310, 2, last_length, 32'h1036);
    enq(2312, 3, 64, 32'hB1);
  endfunction

  // Add eight filler packets that use up the transmit credits
  function automatic void fillers(int unsigned cycle);
    for (int unsigned i = 0; i < 8; i++) enq(cycle + 2 * i, 0, 64, 32'h100 + i);
  endfunction

  initial begin
    int unsigned order  [$];
    int unsigned handles[$];
    int unsigned reasons[$];
    int unsigned classes[$];
    in_entry_t   entry;

    failures = 0;
    model = new(FLOWS, CELLS, DELAY_CLASSES, BUCKETS);

    // Fair queueing within one class
    $display("case fair_queueing");
    events.delete();
    wr(10, 32'h4, 1);
    wr(12, 32'h84, 16);
    wr(INIT, 32'h10000, flow_word(1, 0, 256));
    wr(INIT + 1, 32'h10004, flow_word(1, 0, 256));
    wr(INIT + 2, 32'h10008, flow_word(1, 0, 512));
    wr(INIT + 3, 32'h1000C, flow_word(1, 0, 1024));
    fillers(2100);
    for (int unsigned i = 0; i < 3; i++) begin
      enq(2200 + 6 * i, 1, 256, 32'h11 + i);
      enq(2202 + 6 * i, 2, 256, 32'h21 + i);
      enq(2204 + 6 * i, 3, 256, 32'h31 + i);
    end
    mac_open_cycle  = 2400;
    disc_open_cycle = 0;
    run(3000);
    order = {
      32'h100,
      32'h101,
      32'h102,
      32'h103,
      32'h104,
      32'h105,
      32'h106,
      32'h107,
      32'h11,
      32'h21,
      32'h12,
      32'h13,
      32'h31,
      32'h22,
      32'h23,
      32'h32,
      32'h33
    };
    expect_tx("fair_queueing", order);

    // Same arrivals with the MAC always ready leave in arrival order
    $display("case arrival_order");
    mac_open_cycle = 0;
    run(3000);
    order = {
      32'h100,
      32'h101,
      32'h102,
      32'h103,
      32'h104,
      32'h105,
      32'h106,
      32'h107,
      32'h11,
      32'h21,
      32'h31,
      32'h12,
      32'h22,
      32'h32,
      32'h13,
      32'h23,
      32'h33
    };
    expect_tx("arrival_order", order);

    // Earliest due date across classes
    $display("case earliest_due_date");
    events.delete();
    wr(10, 32'h4, 1);
    wr(12, 32'h80, 1000);
    wr(14, 32'h90, 100);
    wr(INIT, 32'h10000, flow_word(1, 0, 256));
    wr(INIT + 1, 32'h10004, flow_word(1, 0, 256));
    wr(INIT + 2, 32'h10008, flow_word(1, 2, 256));
    fillers(2100);
    enq(2200, 1, 100, 32'hA);
    enq(2202, 2, 100, 32'hB);
    enq(2204, 1, 100, 32'hC);
    enq(2206, 2, 100, 32'hD);
    enq(2300, 1, 100, 32'hE);
    enq(3200, 2, 100, 32'hF);
    mac_open_cycle = 3400;
    run(4000);
    order = {
      32'h100,
      32'h101,
      32'h102,
      32'h103,
      32'h104,
      32'h105,
      32'h106,
      32'h107,
      32'hB,
      32'hD,
      32'hA,
      32'hC,
      32'hE,
      32'hF
    };
    expect_tx("earliest_due_date", order);

    // The key of class 0 is the due time of its head C, not of the older A
    // behind it, so B, due before C, leaves first
    $display("case class_due_order");
    events.delete();
    wr(10, 32'h4, 1);
    wr(12, 32'h84, 16);
    wr(INIT, 32'h10000, flow_word(1, 0, 256));
    wr(INIT + 1, 32'h10004, flow_word(1, 0, 4096));
    wr(INIT + 2, 32'h10008, flow_word(1, 2, 256));
    wr(INIT + 3, 32'h1000C, flow_word(1, 0, 256));
    fillers(2100);
    enq(2200, 1, 100, 32'hA);
    enq(2202, 2, 100, 32'hB);
    enq(2204, 3, 100, 32'hC);
    mac_open_cycle = 2400;
    run(3000);
    order = {
      32'h100, 32'h101, 32'h102, 32'h103, 32'h104, 32'h105, 32'h106, 32'h107, 32'hB, 32'hC, 32'hA
    };
    expect_tx("class_due_order", order);

    // The slow flow's 1500 bytes in bucket 93 are due first, but the head of
    // class 0 is the fast flow in bucket 0, due after the class 2 packet
    $display("case edd_head_key");
    events.delete();
    wr(10, 32'h4, 1);
    wr(12, 32'h84, 22);
    wr(14, 32'h80, 1000);
    wr(16, 32'h90, 1000);
    wr(INIT, 32'h10000, flow_word(1, 1, 256));
    wr(INIT + 1, 32'h10004, flow_word(1, 0, 32'h40000));
    wr(INIT + 2, 32'h10008, flow_word(1, 0, 16));
    wr(INIT + 3, 32'h1000C, flow_word(1, 2, 256));
    fillers(2100);
    enq(2200, 1, 1500, 32'h51);
    enq(2220, 3, 64, 32'h61);
    enq(2240, 2, 64, 32'h71);
    enq(2242, 2, 64, 32'h72);
    mac_open_cycle = 2400;
    run(3000);
    order = {
      32'h100,
      32'h101,
      32'h102,
      32'h103,
      32'h104,
      32'h105,
      32'h106,
      32'h107,
      32'h61,
      32'h71,
      32'h72,
      32'h51
    };
    expect_tx("edd_head_key", order);

    // P1 leaves in slot 101 and H in slot 102, so V passes the stamp of Y
    // (slot 101). At the end of slot 102 Y is raised to 6,400,000 and placed
    // in bucket 6 lower behind P's restamp of slot 101 and ahead of Z, which
    // slot 102 stamped from V.
    $display("case raise_order");
    events.delete();
    wr(10, 32'h4, 1);
    wr(INIT, 32'h10000, flow_word(1, 1, 256));
    wr(INIT + 1, 32'h10004, flow_word(1, 0, 50000));
    wr(INIT + 2, 32'h10008, flow_word(1, 0, 100000));
    wr(INIT + 3, 32'h1000C, flow_word(1, 0, 256));
    wr(INIT + 4, 32'h10010, flow_word(1, 0, 256));
    fillers(2100);
    enq(2200, 1, 64, 32'hA1);
    enq(2202, 1, 65, 32'hA2);
    enq(INIT + 2 * 100 - ENQ_LATENCY, 2, 64, 32'hB1);
    enq(INIT + 2 * 101 - ENQ_LATENCY, 3, 64, 32'hC1);
    enq(INIT + 2 * 102 - ENQ_LATENCY, 4, 64, 32'hD1);
    enq(2260, 3, 64, 32'hC2);
    enq(2262, 3, 64, 32'hC3);
    enq(2264, 4, 64, 32'hD2);
    mac_open_cycle   = 2400;
    disc_open_cycle  = 0;
    mac_single_takes = {INIT + 2 * 100, INIT + 2 * 101};
    run(INIT + 2 * 104);
    expect_value("stamp of P's restamp", model.finish[1], 6450000);
    expect_value("raised stamp of Y", model.finish[3], 6400000);
    expect_value("stamp of Z", model.finish[4], 6416384);
    expect_value("V[0] after slot 102", model.vtime[0], 6400000);
    expect_value("raised stamps", model.stat_raise, 1);
    expect_value("raised stamps placed ahead of a listed flow", model.stat_raise_ahead, 1);
    run(3000);
    mac_single_takes.delete();
    order = {
      32'h100,
      32'h101,
      32'h102,
      32'h103,
      32'h104,
      32'h105,
      32'h106,
      32'h107,
      32'hA1,
      32'hB1,
      32'hA2,
      32'hC1,
      32'hD1,
      32'hC2,
      32'hD2,
      32'hC3
    };
    expect_tx("raise_order", order);
    if (tx_slots.size() == order.size()) begin
      expect_value("slot of P1", tx_slots[8], 101);
      expect_value("slot of H", tx_slots[9], 102);
    end

    // Invalid descriptors of every reason
    $display("case invalid");
    events.delete();
    wr(10, 32'h4, 1);
    wr(INIT, 32'h10004, flow_word(1, 0, 256));
    wr(INIT + 1, 32'h10014, flow_word(0, 3, 0));
    enq(2100, 1500, 100, 32'h1);
    enq(2102, 5, 100, 32'h2);
    enq(2104, 1, 63, 32'h3);
    enq(2106, 1, 9217, 32'h4);
    enq(2108, 5, 10, 32'h5);
    enq(2110, 1, 64, 32'h6);
    enq(2112, 1, 9216, 32'h7);
    mac_open_cycle  = 0;
    disc_open_cycle = 2400;
    run(3000);
    handles = {32'h1, 32'h2, 32'h3, 32'h4, 32'h5};
    reasons = {
      REASON_UNKNOWN_FLOW,
      REASON_DISABLED_FLOW,
      REASON_BAD_LENGTH,
      REASON_BAD_LENGTH,
      REASON_DISABLED_FLOW
    };
    classes = {0, 3, 0, 0, 3};
    expect_disc("invalid", handles, reasons, classes);
    order = {32'h6, 32'h7};
    expect_tx("invalid", order);
    expect_value("DISCARD_UNKNOWN", model.discard_unknown, 1);
    expect_value("DISCARD_DISABLED[3]", model.discard_disabled[3], 2);
    expect_value("DISCARD_LENGTH[0]", model.discard_length[0], 2);
    expect_value("ADMITTED[0]", model.admitted[0], 2);

    // Full discards with a fallback to the low priority
    $display("case full_discard");
    events.delete();
    wr(10, 32'h4, 1);
    wr(INIT, 32'h10000, flow_word(1, 0, 256));
    wr(INIT + 1, 32'h10004, flow_word(1, 0, 256));
    fillers(2100);
    for (int unsigned i = 0; i < 58; i++) enq(2200 + 2 * i, 1, 9216, 32'h1000 + i);
    mac_open_cycle  = 100000;
    disc_open_cycle = 0;
    run(3000);
    handles = {32'h1000, 32'h1001, 32'h1002, 32'h1003};
    reasons = {REASON_PUSHOUT_FULL, REASON_PUSHOUT_FULL, REASON_PUSHOUT_FULL, REASON_PUSHOUT_FULL};
    classes = {0, 0, 0, 0};
    expect_disc("full_discard", handles, reasons, classes);
    expect_value("occupancy", model.occupancy, 54 * 36);
    expect_value("CNT", model.discard_count, 32'h1_0000);
    expect_value("fallbacks", model.stat_fallback, 3);

    // One threshold discard, then CNT + 1 > LW stops them
    $display("case threshold_discard");
    events.delete();
    wr(10, 32'h4, 1);
    wr(12, 32'h10, 10);
    wr(INIT, 32'h10000, flow_word(1, 0, 256));
    wr(INIT + 1, 32'h10004, flow_word(1, 0, 256));
    wr(INIT + 2, 32'h10008, flow_word(1, 1, 256));
    fillers(2100);
    enq(2200, 1, 256, 32'h51);
    enq(2202, 1, 256, 32'h52);
    for (int unsigned i = 0; i < 11; i++) enq(2204 + 2 * i, 2, 256, 32'h60 + i);
    enq(2230, 1, 256, 32'h53);
    enq(2232, 2, 256, 32'h6B);
    mac_open_cycle = 100000;
    run(3000);
    handles = {32'h51};
    reasons = {REASON_PUSHOUT_THRESHOLD};
    classes = {0};
    expect_disc("threshold_discard", handles, reasons, classes);
    expect_value("H", model.high_cells, 12);
    expect_value("CNT", model.discard_count, 32'h1_0000);

    // A flow that empties and refills within one bucket restarts from its previous finish
    $display("case previous_finish");
    events.delete();
    wr(10, 32'h4, 1);
    wr(12, 32'h84, 16);
    wr(INIT, 32'h10000, flow_word(1, 0, 256));
    wr(INIT + 1, 32'h10004, flow_word(1, 0, 300));
    wr(INIT + 2, 32'h1000C, flow_word(1, 0, 256));
    wr(INIT + 3, 32'h10010, flow_word(1, 0, 256));
    fillers(2100);
    enq(2200, 1, 256, 32'hB1);
    enq(2202, 3, 256, 32'hC1);
    enq(2204, 3, 256, 32'hC2);
    enq(2206, 3, 256, 32'hC3);
    mac_single_takes = {2300, 2320};
    enq(2400, 1, 420, 32'hB2);
    enq(2410, 4, 400, 32'hD1);
    mac_open_cycle = 2500;
    run(3000);
    mac_single_takes.delete();
    order = {
      32'h100,
      32'h101,
      32'h102,
      32'h103,
      32'h104,
      32'h105,
      32'h106,
      32'h107,
      32'hB1,
      32'hC1,
      32'hC2,
      32'hD1,
      32'hB2,
      32'hC3
    };
    expect_tx("previous_finish", order);

    // A previous finish within 2^K of V is taken only in V's own bucket. V lies
    // 1,024 below the end of zone 0 at K = 12, and a step of 9216 * 455 falls
    // 1,024 short of a zone.
    $display("case previous_finish_bucket");
    events.delete();
    wr(10, 32'h4, 1);
    wr(12, 32'h84, 12);
    wr(INIT, 32'h10004, flow_word(1, 0, 455));
    wr(INIT + 1, 32'h10008, flow_word(1, 0, 455));
    mac_open_cycle = 0;
    run(INIT + 40);
    model.vtime[0] = 4194304 - 1024;
    for (int unsigned f = 1; f <= 2; f++) begin
      model.prev_valid[f] = 1;
      model.prev_epoch[f] = model.epoch[0];
    end
    model.prev_finish[1] = 4194304 + 1024;
    model.prev_finish[2] = 4194304 - 512;
    entry = '0;
    entry.length = 9216;
    for (int unsigned f = 1; f <= 2; f++) begin
      entry.flow   = 14'(f);
      entry.handle = 20'(32'hE0 + f);
      model.admit(entry);
    end
    expect_value("finish of A, from V", model.finish[1], 8386560);
    expect_value("finish of B, from its previous finish", model.finish[2], 8387072);

    // A new flow waits VISIBLE_LATENCY slots before it can overtake a backlogged one
    $display("case visible_order");
    events.delete();
    wr(10, 32'h4, 1);
    wr(12, 32'h84, 12);
    wr(INIT, 32'h10000, flow_word(1, 1, 256));
    wr(INIT + 1, 32'h10004, flow_word(1, 0, 256));
    wr(INIT + 2, 32'h10008, flow_word(1, 0, 1));
    fillers(2100);
    for (int unsigned i = 0; i < 10; i++) enq(2200 + 2 * i, 1, 64, 32'hA1 + i);
    enq(2404, 2, 64, 32'hB1);
    mac_open_cycle  = 2400;
    disc_open_cycle = 0;
    run(3000);
    order = {
      32'h100,
      32'h101,
      32'h102,
      32'h103,
      32'h104,
      32'h105,
      32'h106,
      32'h107,
      32'hA1,
      32'hA2,
      32'hA3,
      32'hA4,
      32'hA5,
      32'hA6,
      32'hB1,
      32'hA7,
      32'hA8,
      32'hA9,
      32'hAA
    };
    expect_tx("visible_order", order);
    if (tx_slots.size() == order.size()) begin
      expect_value("slot of A5", tx_slots[12], 181);
      expect_value("slot of B1", tx_slots[14], 183);
    end

    // B1 was stamped 81,984 after A5, and A6 carried V to 98,304 in slot 182
    expect_value("previous finish of B, raised", model.prev_finish[2], 98304);
    expect_value("raised stamps", model.stat_raise, 1);

    // A class emptied by a departure restarts before a new flow is stamped in the same slot
    $display("case restart_and_arrival");
    events.delete();
    wr(10, 32'h4, 1);
    wr(INIT, 32'h10004, flow_word(1, 0, 256));
    wr(INIT + 1, 32'h10008, flow_word(1, 0, 512));
    enq(2200, 1, 64, 32'hA1);
    enq(2204, 2, 64, 32'hB1);
    mac_open_cycle = 0;
    run(2400);
    order = {32'hA1, 32'hB1};
    expect_tx("restart_and_arrival", order);
    if (tx_slots.size() == 2) begin
      expect_value("slot of A1", tx_slots[0], 81);
      expect_value("slot of B1", tx_slots[1], 83);
    end
    expect_value("previous finish of A", model.prev_finish[1], 16384);
    expect_value("previous finish of B", model.prev_finish[2], 32768);
    expect_value("previous epoch of B", model.prev_epoch[2], 1);
    expect_value("E[0]", model.epoch[0], 2);

    // A full discard due as a low flow enters an empty class falls back to the high class
    $display("case visible_fallback");
    events.delete();
    wr(10, 32'h4, 1);
    wr(INIT, 32'h10000, flow_word(1, 3, 256));
    wr(INIT + 1, 32'h10004, flow_word(1, 0, 256));
    wr(INIT + 2, 32'h10008, flow_word(1, 1, 256));
    fillers(2100);
    for (int unsigned i = 0; i < 54; i++) enq(2200 + 2 * i, 2, 9216, 32'h1000 + i);
    enq(2308, 2, 8192, 32'h1036);
    enq(2310, 1, 64, 32'hA1);
    mac_open_cycle  = 100000;
    disc_open_cycle = 0;
    run(3000);
    handles = {32'h1000};
    reasons = {REASON_PUSHOUT_FULL};
    classes = {1};
    expect_disc("visible_fallback", handles, reasons, classes);
    expect_value("fallbacks", model.stat_fallback, 1);
    expect_value("CNT", model.discard_count, -64'sh1_0000);
    expect_value("occupancy", model.occupancy, 1941);
    expect_value("class 0 packets", model.class_packets[0], 1);

    // Pushout of a class head while a flow that is not yet visible waits in the class
    $display("case visible_pushout");
    pushout_scene(512, 7936);
    enq(2200, 1, 64, 32'hA1);
    mac_open_cycle = 100000;
    run(3000);
    handles = {32'hA1};
    reasons = {REASON_PUSHOUT_FULL};
    classes = {0};
    expect_disc("visible_pushout", handles, reasons, classes);
    expect_value("V[0]", model.vtime[0], 16384);
    expect_value("E[0]", model.epoch[0], 0);
    expect_value("finish of B", model.finish[3], 32768);
    expect_value("raised stamps", model.stat_raise, 0);
    expect_value("CNT", model.discard_count, 32'h1_0000);
    expect_value("occupancy", model.occupancy, 1976);

    // The same pushout with B stamped 8,192 at w = 128, behind the pushed-out
    // finish time, so B is raised to V = 16,384 at the end of the next slot
    $display("case pushout_raise");
    pushout_scene(128, 7936);
    enq(2200, 1, 64, 32'hA1);
    mac_open_cycle = 100000;
    run(3000);
    handles = {32'hA1};
    reasons = {REASON_PUSHOUT_FULL};
    classes = {0};
    expect_disc("pushout_raise", handles, reasons, classes);
    expect_value("V[0]", model.vtime[0], 16384);
    expect_value("finish of B", model.finish[3], 16384);
    expect_value("raised stamps", model.stat_raise, 1);

    // The pushout of A1 passes B in the slot that admits B, so class 0 has no head in the next
    // slot. A class 1 jumbo, due 1,000 cycles after A2, takes that slot's credit, and B,
    // raised to V, leaves before A2.
    $display("case pushout_hold");
    pushout_scene(128, 7680);
    wr(INIT + 4, 32'h88, 1000);
    enq(2196, 1, 64, 32'hA1);
    enq(2198, 1, 64, 32'hA2);
    // Open the MAC so that the first credit comes back for the slot after the pushout (135)
    mac_open_cycle = 2317;
    run(3000);
    handles = {32'hA1};
    reasons = {REASON_PUSHOUT_FULL};
    classes = {0};
    expect_disc("pushout_hold", handles, reasons, classes);
    $display("  pushout in slot %0d", disc_seen.size() != 0 ? disc_seen[0].slot : -1);
    order = {
      32'h100,
      32'h101,
      32'h102,
      32'h103,
      32'h104,
      32'h105,
      32'h106,
      32'h107,
      32'h1000,
      32'hB1,
      32'hA2
    };
    while (tx_seen.size() > order.size()) void'(tx_seen.pop_back());
    expect_tx("pushout_hold", order);
    expect_value("held slots", model.stat_hold, 1);
    mac_open_cycle = 100000;

    // Two lists per bucket: the lower half leaves before the upper half
    $display("case bucket_halves");
    events.delete();
    wr(10, 32'h4, 1);
    wr(12, 32'h84, 16);
    wr(INIT, 32'h10000, flow_word(1, 1, 256));
    wr(INIT + 1, 32'h10004, flow_word(1, 0, 256));
    wr(INIT + 2, 32'h10008, flow_word(1, 0, 256));
    wr(INIT + 3, 32'h1000C, flow_word(1, 0, 256));
    fillers(2100);
    enq(2200, 1, 200, 32'hB1);
    enq(2202, 2, 64, 32'hB2);
    enq(2204, 3, 100, 32'hB3);
    mac_open_cycle  = 2400;
    disc_open_cycle = 0;
    run(3000);
    order = {
      32'h100, 32'h101, 32'h102, 32'h103, 32'h104, 32'h105, 32'h106, 32'h107, 32'hB2, 32'hB3, 32'hB1
    };
    expect_tx("bucket_halves", order);

    // Flow-table writes that complete in cycle S(j) + 1 against transfers just before
    $display("case flow_table_timing");
    events.delete();
    wr(10, 32'h4, 1);
    wr(INIT, 32'h10000, flow_word(1, 1, 256));
    for (int unsigned f = 1; f <= 4; f++) wr(INIT + 1 + f, 32'h10000 + 4 * f, flow_word(1, 0, 256));
    fillers(2100);
    enq(INIT + 2 * 100 - 2, 1, 100, 32'hC1);
    wr(INIT + 2 * 100 + 1, 32'h10004, flow_word(1, 0, 512));
    enq(INIT + 2 * 150 - 1, 2, 100, 32'hC2);
    wr(INIT + 2 * 150 + 1, 32'h10008, flow_word(1, 0, 512));
    enq(INIT + 2 * 200 - 2, 3, 100, 32'hC3);
    wr(INIT + 2 * 200 + 1, 32'h1000C, flow_word(1, 2, 256));
    enq(INIT + 2 * 250 - 1, 4, 100, 32'hC4);
    wr(INIT + 2 * 250 + 1, 32'h10010, flow_word(1, 2, 256));
    mac_open_cycle = 100000;
    run(3000);
    expect_value("finish of a transfer in S(j) - 2, stamped in slot j + 2", model.finish[1], 51200);
    expect_value("finish of a transfer in S(j) - 1", model.finish[2], 51200);
    expect_value("class after a refused change", model.cfg_class[3], 0);
    expect_value("class after an accepted change", model.cfg_class[4], 2);
    expect_value("class 0 packets", model.class_packets[0], 3);
    expect_value("class 2 packets", model.class_packets[2], 1);
    expect_value("ERROR", model.error_bit, 1);

    // Weight write that completes in S(300) + 1 against stamps of slots 301 and 302
    $display("case weight_latency");
    events.delete();
    wr(10, 32'h4, 1);
    wr(INIT, 32'h10000, flow_word(1, 1, 256));
    wr(INIT + 1, 32'h10004, flow_word(1, 0, 256));
    wr(INIT + 2 * 300 + 1, 32'h10004, flow_word(1, 0, 512));
    fillers(2100);
    enq(2200, 1, 100, 32'hD1);
    enq(2202, 1, 100, 32'hD2);
    mac_open_cycle   = 100000;

    // Restamp by a departure in slot 301 takes the old weight, in slot 302 the new
    mac_single_takes = {INIT + 2 * 300};
    run(INIT + 2 * 320);
    expect_value("restamp in slot j + 1", model.finish[1], 51200);
    mac_single_takes = {INIT + 2 * 300 + 1};
    run(INIT + 2 * 320);
    expect_value("restamp in slot j + 2", model.finish[1], 76800);
    mac_single_takes.delete();

    // Stamp of a waiting descriptor admitted in slot 301, then in slot 302
    void'(events.pop_back());
    void'(events.pop_back());
    enq(INIT + 2 * 300 - 4, 1, 100, 32'hD3);
    run(INIT + 2 * 320);
    expect_value("stamp of a transfer in S(j) - 4 in slot j + 1", model.finish[1], 25600);
    void'(events.pop_back());
    enq(INIT + 2 * 300 - 3, 1, 100, 32'hD4);
    run(INIT + 2 * 320);
    expect_value("stamp of a transfer in S(j) - 3 in slot j + 2", model.finish[1], 51200);

    // Meters after one interval and the loss weight load 32 slots later
    $display("case loss_weight");
    events.delete();
    wr(10, 32'h4, 1);
    wr(INIT, 32'h10004, flow_word(1, 0, 256));
    wr(INIT + 1, 32'h10008, flow_word(1, 1, 256));
    for (int unsigned i = 0; i < 10; i++) enq(2100 + 20 * i, 1, 100, 32'h200 + i);
    for (int unsigned i = 0; i < 5; i++) enq(2110 + 20 * i, 2, 100, 32'h300 + i);
    mac_open_cycle = 0;
    run(INIT + 2 * (32768 + 32) - 1);
    expect_value("M[0]", model.meter[0], 640);
    expect_value("M[1]", model.meter[1], 320);
    expect_value("LW before the load", model.loss_weight, 32'h1_0000);
    run(INIT + 2 * (32768 + 32));
    expect_value("LW after the load", model.loss_weight, 32'h10_0000);
    run(INIT + 2 * (2 * 32768));
    expect_value("M[0] after an idle interval", model.meter[0], 480);
    expect_value("M[1] after an idle interval", model.meter[1], 240);

    // Bucket shift writes from S(100) - 1 to S(100) + 6 around a lone packet
    // admitted in slot 100 and sent in slot 102, each raising the shift
    $display("case bucket_shift_refusal");
    events.delete();
    wr(10, 32'h4, 1);
    wr(20, 32'h84, 12);
    wr(INIT + 1, 32'h10004, flow_word(1, 0, 256));
    enq(INIT + 2 * 100 - 6, 1, 64, 32'hE1);
    for (int offset = -1; offset <= 6; offset++) wr(INIT + 2 * 100 + offset, 32'h84, 14 + offset);
    mac_open_cycle = 0;
    run(INIT + 2 * 120);
    expect_tx("lone packet", {32'hE1});
    for (int offset = -1; offset <= 6; offset++)
    expect_value($sformatf(
                 "refusal of the write in S(100) %s%0d",
                 (offset < 0) ? "- " : "+ ",
                 (offset < 0) ? -offset : offset
                 ), write_refused[4+offset], (offset >= 2 && offset <= 5) ? 1 : 0);
    expect_value("K[0]", model.shift[0], 20);

    // A DISCARD_COUNT read in the load slot can return CNT after the clamp.
    // CNT reaches 1.0 by a low pushout in slot 32774, LW loads 0.25 in slot
    // 32800, and the high pushout of that slot leaves CNT at 0.
    $display("case load_clamp_read");
    events.delete();
    wr(10, 32'h4, 1);
    wr(20, 32'h14, 32'h40);
    wr(INIT, 32'h10004, flow_word(1, 0, 256));
    wr(INIT + 1, 32'h10008, flow_word(1, 1, 256));
    for (int unsigned i = 0; i < 8; i++) enq(2100 + 4 * i, 1 + i % 2, 64, 32'h400 + i);
    for (int unsigned i = 0; i < 54; i++) enq(2200 + 4 * i, 1 + i % 2, 9216, 32'h500 + i);
    enq(2430, 1, 4096, 32'h600);
    enq(2434, 2, 4096, 32'h601);
    enq(INIT + 2 * 32774 - 6, 1, 9216, 32'h602);
    enq(INIT + 2 * 32800 - 6, 2, 9216, 32'h603);
    mac_open_cycle  = 32'hFFFF_FFFF;
    disc_open_cycle = 0;
    run(INIT + 2 * 32800 - 1);
    expect_value("occupancy", model.occupancy, CELLS - 72);
    expect_value("CNT before the load", model.discard_count, 32'h1_0000);
    expect_value("LW to load", model.pending_lw, 32'h4000);
    run(INIT + 2 * 32800);
    expect_value("CNT after the load slot", model.discard_count, 0);
    expect_value("pushouts", model.disc_decided, 2);
    for (int unsigned cycle = INIT + 2 * 32800; cycle <= INIT + 2 * 32800 + 1; cycle++) begin
      expect_read($sformatf("read in cycle %0d, end of slot 32799", cycle), cycle, 32'h24,
                  32'h1_0000, 1);
      expect_read($sformatf("read in cycle %0d, clamped", cycle), cycle, 32'h24, 32'h4000, 1);
      expect_read($sformatf("read in cycle %0d, end of slot 32800", cycle), cycle, 32'h24, 0, 1);
      expect_read($sformatf("read in cycle %0d, other", cycle), cycle, 32'h24, 32'h8000, 0);
    end
    run(INIT + 2 * 32801);
    expect_read("read in slot 32801, clamped", INIT + 2 * 32801, 32'h24, 32'h4000, 0);
    expect_read("LOSS_WEIGHT in slot 32801", INIT + 2 * 32801, 32'h28, 32'h4000, 1);

    if (failures == 0) $display("PASS sqm_model_test");
    else $display("FAIL sqm_model_test %0d failures", failures);
    if (failures != 0) $fatal(1, "model test failed");
    $finish;
  end

endmodule

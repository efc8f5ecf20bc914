// Slushy-QM stamp base tests

// Shortfall of the largest finish step below one zone at a bucket shift
function automatic longint zone_gap(int unsigned shift);
  return (longint'(BUCKETS_PER_ZONE) << shift) - 64'd9216 * longint'(weight_limit(shift));
endfunction

// Flow X empties in epoch e0 with a finish in bucket 0 of zone 1. After the
// epoch wraps to e0, V stands within one bucket width below that finish, in
// the last bucket of zone 0, and X comes back with a step of almost one zone.
// Taken as the base, the previous finish would put X into bucket 0 of zone 0,
// ahead of V's own list.
task automatic test_stamp_other_bucket();  /*verilator no_inline_task*/
  int unsigned shift;
  longint zone;
  longint gap;
  longint step;
  longint distance;
  longint expected_finish;
  int unsigned weight;
  int unsigned start_epoch;
  int unsigned restarts;
  int unsigned flow_x;
  int unsigned flow_w;
  int unsigned flow_y;
  int unsigned flow_z;
  int unsigned flow_q;
  int unsigned flow_filler;
  int unsigned position_x;
  int unsigned position_z;

  // Pick a shift whose largest step falls short of a zone by under half a bucket
  shift = 12;
  while (2 * zone_gap(shift) >= (longint'(1) << shift)) shift++;
  zone   = longint'(BUCKETS_PER_ZONE) << shift;
  weight = weight_limit(shift);
  step   = 64'd9216 * longint'(weight);
  gap    = zone_gap(shift);
  tb_note($sformatf(
          "bucket shift %0d, zone %0d, inverse weight %0d, step %0d, %0d short of the zone",
          shift,
          zone,
          weight,
          step,
          gap
          ));

  wait_init();
  write_ok(ADDR_CTRL, 1);
  write_ok(ADDR_BUCKET_SHIFT, shift);
  flow_x = fresh_flow();
  flow_w = fresh_flow();
  flow_y = fresh_flow();
  flow_z = fresh_flow();
  flow_q = fresh_flow();
  flow_filler = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * flow_x), flow_word(1, 0, weight));
  write_ok(ADDR_FLOW + 18'(4 * flow_w), flow_word(1, 0, 32'(gap / 32)));
  write_ok(ADDR_FLOW + 18'(4 * flow_y), flow_word(1, 0, weight));
  write_ok(ADDR_FLOW + 18'(4 * flow_z), flow_word(1, 0, weight));
  write_ok(ADDR_FLOW + 18'(4 * flow_q), flow_word(1, 0, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_filler), flow_word(1, 1, 256));
  start_epoch = u_scoreboard.model.epoch[0];

  // Carry V to 2 * gap with W, then stamp X from there to zone + gap
  use_tx_credits(flow_filler);
  u_fabric.send_any(flow_w, 64);
  u_fabric.send_any(flow_w, 64);
  wait_cycles(40);
  transmit_one();
  wait_cycles(20);
  if (u_scoreboard.model.vtime[0] != 2 * gap)
    tb_fail($sformatf(
            "cycle=%0d V[0] %0d after W's first packet, not %0d",
            now_cycle(),
            u_scoreboard.model.vtime[0],
            2 * gap
            ));
  u_fabric.send(flow_x, 9216, 32'hA0000);
  wait_cycles(40);
  drain_all();
  if (!u_scoreboard.model.prev_valid[flow_x] ||
      u_scoreboard.model.prev_finish[flow_x] != zone + gap ||
      u_scoreboard.model.prev_epoch[flow_x] != start_epoch ||
      u_scoreboard.model.epoch[0] != ((start_epoch + 1) & 16'hFFFF))
    tb_fail($sformatf(
            "cycle=%0d X left with Pv %0b, finish %0d, epoch %0d, class epoch now %0d",
            now_cycle(),
            u_scoreboard.model.prev_valid[flow_x],
            u_scoreboard.model.prev_finish[flow_x],
            u_scoreboard.model.prev_epoch[flow_x],
            u_scoreboard.model.epoch[0]
            ));
  tb_note($sformatf(
          "cycle %0d: X left with finish %0d in epoch %0d",
          now_cycle(),
          u_scoreboard.model.prev_finish[flow_x],
          start_epoch
          ));

  // Restart class 0 until its epoch is back at X's
  // Each packet of Q leaves before the next one is admitted, so every one
  // empties the class.
  restarts = (start_epoch - u_scoreboard.model.epoch[0]) & 16'hFFFF;
  for (int unsigned i = 0; i < restarts; i++) begin
    u_fabric.send_any(flow_q, 64);
    wait_cycles(6);
    if (i % 8192 == 0) tb_note($sformatf("cycle %0d: %0d more class restarts", now_cycle(), i));
  end
  wait_cycles(40);
  if (u_scoreboard.model.epoch[0] != start_epoch)
    tb_fail($sformatf(
            "cycle=%0d class 0 epoch %0d after %0d restarts, X carries %0d",
            now_cycle(),
            u_scoreboard.model.epoch[0],
            restarts,
            start_epoch
            ));
  tb_note($sformatf("cycle %0d: class 0 epoch back at %0d", now_cycle(), start_epoch));

  // Carry V to zone - gap with Y while Z waits behind Y in the same list
  use_tx_credits(flow_filler);
  u_fabric.send(flow_y, 9216, 32'hB0000);
  u_fabric.send(flow_z, 9216, 32'hC0000);
  wait_cycles(40);
  transmit_one();
  wait_cycles(20);

  // Check the case: Fp would be taken by distance and epoch, but lies in the next bucket
  distance = (u_scoreboard.model.prev_finish[flow_x] - u_scoreboard.model.vtime[0]) & FIN_MASK;
  tb_note($sformatf(
          "cycle %0d: V[0] %0d, E[0] %0d, X has Pv %0b, Fp %0d, Ep %0d, %0d ahead of V",
          now_cycle(),
          u_scoreboard.model.vtime[0],
          u_scoreboard.model.epoch[0],
          u_scoreboard.model.prev_valid[flow_x],
          u_scoreboard.model.prev_finish[flow_x],
          u_scoreboard.model.prev_epoch[flow_x],
          distance
          ));
  if (u_scoreboard.model.vtime[0] != zone - gap || u_scoreboard.model.flow_count[flow_y] != 0 ||
      u_scoreboard.model.flow_count[flow_z] != 1)
    tb_fail($sformatf(
            "cycle=%0d Y has not left alone, V[0] %0d", now_cycle(), u_scoreboard.model.vtime[0]));
  if (!u_scoreboard.model.prev_valid[flow_x] ||
      u_scoreboard.model.prev_epoch[flow_x] != u_scoreboard.model.epoch[0] ||
      distance >= (longint'(1) << shift) ||
      (u_scoreboard.model.prev_finish[flow_x] >> shift) ==
      (u_scoreboard.model.vtime[0] >> shift))
    tb_fail($sformatf("cycle=%0d the previous finish of X is not one bucket ahead of V", now_cycle()
            ));

  // Backlog X, which must be stamped from V into the last bucket of zone 1
  u_scoreboard.keep_log = 1;
  u_scoreboard.tx_log.delete();
  u_fabric.send(flow_x, 9216, 32'hA0001);
  wait_cycles(40);
  expected_finish = (zone - gap + step) & FIN_MASK;
  tb_note($sformatf(
          "cycle %0d: X stamped %0d, bucket %0d of zone %0d",
          now_cycle(),
          u_scoreboard.model.finish[flow_x],
          (u_scoreboard.model.finish[flow_x] >> shift) % BUCKETS_PER_ZONE,
          (u_scoreboard.model.finish[flow_x] / zone) % 2
          ));
  if (u_scoreboard.model.finish[flow_x] != expected_finish)
    tb_fail($sformatf(
            "cycle=%0d X stamped %0d, not %0d from V",
            now_cycle(),
            u_scoreboard.model.finish[flow_x],
            expected_finish
            ));

  // Release the MAC and check that Z, in V's list, leaves before X
  u_mac.hold = 0;
  wait_cycles(100);
  position_x = u_scoreboard.tx_log.size();
  position_z = u_scoreboard.tx_log.size();
  foreach (u_scoreboard.tx_log[i]) begin
    if (u_scoreboard.tx_log[i] == 32'hA0001) position_x = i;
    if (u_scoreboard.tx_log[i] == 32'hC0000) position_z = i;
  end
  tb_note({"order after the release:", handle_list(u_scoreboard.tx_log)});
  if (position_x == u_scoreboard.tx_log.size() || position_z == u_scoreboard.tx_log.size())
    tb_fail("X or Z has not left");
  if (position_x < position_z) tb_fail("X left ahead of Z, which sits in the list of V");
  u_scoreboard.keep_log = 0;
  finish_test();
endtask

task automatic run_stamp_test(string name);
  case (name)
    "stamp_other_bucket": test_stamp_other_bucket();
    default: tb_fail("unknown test");
  endcase
endtask

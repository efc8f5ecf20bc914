// Slushy-QM flow-table access tests

// Longest PREADY wait of a flow-table access after the sweep
localparam int unsigned FLOW_ACCESS_WAIT_MAX = 4;

// Flow-table accesses and enqueue transfers seen by the monitor
longint table_cycle = 0;
longint table_start = -1;
longint table_last_start = -1;
longint table_last_end = -1;
longint table_first_enqueue = -1;
int unsigned table_last_wait = 0;
int unsigned table_worst_wait = 0;
int unsigned table_wait_count[16];
int unsigned table_enqueues = 0;

function automatic bit table_address(logic [17:0] address);
  return address[17:16] == 2'b01;
endfunction

// Measure each access phase to the flow table and count enqueue transfers
always @(posedge clk) begin
  if (!rst_n) begin
    table_cycle = 0;
    table_start = -1;
    table_first_enqueue = -1;
  end else begin
    if (psel && penable && table_address(paddr)) begin
      if (table_start < 0) table_start = table_cycle;
      if (pready) begin
        table_last_wait  = int'(table_cycle - table_start);
        table_last_start = table_start;
        table_last_end   = table_cycle;
        if (table_last_wait > table_worst_wait) table_worst_wait = table_last_wait;
        if (table_last_wait < 16) table_wait_count[table_last_wait]++;
        table_start = -1;
      end
    end
    if (enq_valid && enq_ready) begin
      table_enqueues++;
      if (table_first_enqueue < 0) table_first_enqueue = table_cycle;
    end
    table_cycle++;
  end
end

function automatic string wait_histogram();
  string text;
  text = "";
  foreach (table_wait_count[w])
  if (table_wait_count[w] != 0) text = {text, $sformatf(" %0d:%0d", w, table_wait_count[w])};
  return text;
endfunction

// Start the wait statistics afresh
function automatic void clear_wait_counts();
  table_worst_wait = 0;
  foreach (table_wait_count[w]) table_wait_count[w] = 0;
endfunction

function automatic string access_kind(bit write);
  string kind;
  kind = write ? "write" : "read";
  return kind;
endfunction

// Run one flow-table access and check its wait
task automatic table_access(bit write, int unsigned flow, logic [31:0] data,
                            output logic [31:0] read_data);
  bit slverr;
  bit aborted;
  u_apb.access(write, ADDR_FLOW + 18'(4 * flow), data, 4'hF, read_data, slverr, aborted);
  if (aborted) tb_fail($sformatf("cycle=%0d flow-table access cut by reset", now_cycle()));
  if (slverr)
    tb_fail($sformatf(
            "cycle=%0d flow-table %s of flow %0d refused", now_cycle(), access_kind(write), flow));
  if (table_last_wait > FLOW_ACCESS_WAIT_MAX)
    tb_fail($sformatf(
            "cycle=%0d flow-table %s of flow %0d waited %0d cycles, bound %0d",
            table_last_end,
            access_kind(
                write
            ),
            flow,
            table_last_wait,
            FLOW_ACCESS_WAIT_MAX
            ));
endtask

// Wait until the monitor is in a given cycle, at the falling edge
task automatic wait_table_cycle(longint target);
  do @(negedge clk); while (table_cycle < target);
endtask

// Flow-table reads and writes every 1000 cycles under 64-byte overload
task automatic test_flow_table_load();  /*verilator no_inline_task*/
  int unsigned accesses;
  int unsigned reads;
  int unsigned writes;
  int unsigned flow;
  int unsigned mac_release;
  int unsigned enqueues;
  longint first_cycle;
  longint span;
  real rate;
  logic [31:0] data;
  logic [31:0] enabled_words[$];
  logic [31:0] disabled_words[$];

  basic_setup(flow_count, 20000);
  accesses = (run_cycles == 0) ? 60 : run_cycles / 1000;

  // Keep the words that rewrites put back
  foreach (flow_ids[i]) begin
    read_reg(ADDR_FLOW + 18'(4 * flow_ids[i]), data);
    enabled_words.push_back(data);
  end
  foreach (u_fabric.disabled_flows[i]) begin
    read_reg(ADDR_FLOW + 18'(4 * u_fabric.disabled_flows[i]), data);
    disabled_words.push_back(data);
  end

  // Fill the buffer behind a held MAC, then let it run at line rate
  u_fabric.length_mode = 1;
  u_fabric.fixed_length = 64;
  u_fabric.load_percent = 400;
  u_mac.paced = 1;
  u_mac.stall_permille = 0;
  u_bufmgr.busy_permille = 0;
  u_mac.hold = 1;
  mac_release = accesses;
  u_fabric.running = 1;
  tb_note($sformatf(
          "%0d flows, 64-byte packets at 400%% load, %0d accesses", flow_ids.size(), accesses));

  wait_table_cycle(table_cycle + 100);
  first_cycle = table_cycle;
  enqueues = table_enqueues;
  clear_wait_counts();
  reads  = 0;
  writes = 0;
  for (int unsigned i = 0; i < accesses; i++) begin
    // Start every fourth pair a cycle later, so that both slot phases are hit
    wait_table_cycle(first_cycle + 1000 * longint'(i) + longint'((i / 4) % 2));

    // Release the MAC once full discards have started
    if (u_mac.hold && u_scoreboard.model.occupancy >= NUM_CELLS - 72) begin
      u_mac.hold  = 0;
      mac_release = i;
      tb_note($sformatf(
              "cycle %0d: occupancy %0d, MAC released", now_cycle(), u_scoreboard.model.occupancy));
    end

    case (i % 4)
      0: begin
        flow = flow_ids[(i/4)%flow_ids.size()];
        table_access(0, flow, 0, data);
        reads++;
      end
      1: begin
        // Alternate each flow between its own weight and half of it
        flow = flow_ids[(i/4)%flow_ids.size()];
        data = enabled_words[(i/4)%flow_ids.size()];
        if ((i / (4 * flow_ids.size())) % 2 == 0 && data[24:0] > 1) data[24:0] = data[24:0] / 2;
        table_access(1, flow, data, data);
        writes++;
      end
      2: begin
        flow = (i * 7919 + 13) % NUM_FLOWS;
        table_access(0, flow, 0, data);
        reads++;
      end
      default: begin
        flow = u_fabric.disabled_flows[(i/4)%disabled_words.size()];
        table_access(1, flow, disabled_words[(i/4)%disabled_words.size()], data);
        writes++;
      end
    endcase
    if (i % 10 == 0)
      tb_note($sformatf(
              "cycle %0d: access %0d to flow %0d waited %0d cycles, occupancy %0d",
              table_last_end,
              i,
              flow,
              table_last_wait,
              u_scoreboard.model.occupancy
              ));
  end

  // Enqueue rate from the first access to the end of the last
  span = table_last_end + 1 - first_cycle;
  enqueues = table_enqueues - enqueues;
  rate = real'(enqueues) * 2.0 / real'(span);
  u_fabric.running = 0;
  u_mac.hold = 0;
  $display("measured: %0d flow-table accesses (%0d reads, %0d writes), worst wait %0d cycles",
           reads + writes, reads, writes, table_worst_wait);
  $display("measured: waits in cycles:count%s", wait_histogram());
  $display(
      "measured: %0d enqueue transfers in %0d cycles, %.4f per slot, MAC released at access %0d",
      enqueues, span, rate, mac_release);
  $display("measured: %0d transmitted, %0d discarded, %0d full and %0d threshold pushouts",
           u_scoreboard.tx_count, u_scoreboard.disc_count, u_scoreboard.reason_count[0],
           u_scoreboard.reason_count[1]);
  if (table_worst_wait > FLOW_ACCESS_WAIT_MAX)
    tb_fail($sformatf(
            "worst flow-table wait %0d cycles, bound %0d", table_worst_wait, FLOW_ACCESS_WAIT_MAX));
  if (longint'(enqueues) * 2 + 2 < span)
    tb_fail(
        $sformatf(
        "enqueue rate expected 1.0000 per slot seen %.4f (%0d in %0d cycles)", rate, enqueues, span
        ));
  finish_test();
endtask

// Present a descriptor now, so that it transfers in the first ready cycle
task automatic present_descriptor(int unsigned flow);
  fork
    u_fabric.send_any(flow, 64);
  join_none
endtask

// Flow-table access and enqueue transfer in the first cycle after the sweep
task automatic first_cycle_round(bit write, int unsigned flow, int unsigned other_flow,
                                 logic [31:0] word);
  logic [31:0] data;
  if (table_cycle > longint'(INIT_CYCLES) - 8)
    tb_fail($sformatf("cycle=%0d the sweep ended before the round was set up", table_cycle));
  write_ok(ADDR_CTRL, 1);
  present_descriptor(other_flow);

  // Setup phase in the last sweep cycle, access phase from the first cycle after it
  wait_table_cycle(longint'(INIT_CYCLES) - 1);
  table_access(write, flow, word, data);
  $display("measured: flow-table %s of flow %0d, access phase from cycle %0d, PREADY in %0d",
           access_kind(write), flow, table_last_start, table_last_end);
  $display("measured: first enqueue transfer in cycle %0d, sweep ends after cycle %0d",
           table_first_enqueue, INIT_CYCLES - 1);
  if (table_last_start != longint'(INIT_CYCLES))
    tb_fail($sformatf("access phase began in cycle %0d, not %0d", table_last_start, INIT_CYCLES));
  if (table_first_enqueue != longint'(INIT_CYCLES))
    tb_fail($sformatf(
            "first enqueue transfer in cycle %0d, not %0d", table_first_enqueue, INIT_CYCLES));
endtask

task automatic test_flow_table_first_cycle();  /*verilator no_inline_task*/
  int unsigned flow;
  int unsigned other_flow;
  logic [31:0] data;
  flow = fresh_flow();
  other_flow = fresh_flow();
  u_mac.paced = 0;
  u_mac.stall_permille = 0;

  // Enable a flow while a descriptor of a swept flow arrives
  tb_note("write in the first cycle after the sweep");
  first_cycle_round(1, flow, other_flow, flow_word(1, 0, 256));
  read_reg(ADDR_FLOW + 18'(4 * flow), data);
  for (int unsigned i = 0; i < 4; i++) u_fabric.send_any(flow, 64 + 100 * i);
  wait_cycles(200);
  if (u_scoreboard.tx_count != 4 || u_scoreboard.disc_count != 1)
    tb_fail($sformatf(
            "cycle=%0d expected 4 transmits and 1 discard, seen %0d and %0d",
            now_cycle(),
            u_scoreboard.tx_count,
            u_scoreboard.disc_count
            ));

  // Read the swept entry while a descriptor of it arrives
  tb_note("read in the first cycle after the sweep");
  reset_block(4 + $urandom % 8);
  first_cycle_round(0, flow, flow, 0);
  write_ok(ADDR_FLOW + 18'(4 * flow), flow_word(1, 1, 512));
  for (int unsigned i = 0; i < 4; i++) u_fabric.send_any(flow, 64);
  wait_cycles(200);

  // ENABLE written in cycle 0, a descriptor offered from cycle 1, a table read behind them
  tb_note("register write in the first cycle after reset");
  reset_in_access(flow);
  finish_test();
endtask

// Release reset so that a register write has its access phase in cycle 0
task automatic reset_in_access(int unsigned flow);
  logic [31:0] data;
  bit slverr;
  bit aborted;
  @(posedge clk);
  rst_n <= 0;
  repeat (4 + $urandom % 8) @(posedge clk);
  u_apb.hold_in_reset = 1;
  @(negedge clk);
  fork
    u_apb.access(1, ADDR_CTRL, 1, 4'hF, data, slverr, aborted);
    begin
      @(posedge clk);
      rst_n <= 1;
    end
  join
  u_apb.hold_in_reset = 0;
  $display("measured: CTRL write, access phase from cycle %0d, PREADY in %0d", u_apb.last_start,
           u_apb.last_end);
  if (aborted || slverr || u_apb.last_start != 0 || u_apb.last_end != 0)
    tb_fail($sformatf(
            "CTRL write with its access phase in cycle 0 ended in cycle %0d (aborted %0b, %s)",
            u_apb.last_end,
            aborted,
            slverr ? "refused" : "accepted"
            ));
  fork
    u_fabric.send_any(flow, 64);
    begin
      u_apb.access(0, ADDR_FLOW + 18'(4 * flow), 0, 4'h0, data, slverr, aborted);
      $display("measured: flow-table read, access phase from cycle %0d, PREADY in %0d",
               u_apb.last_start, u_apb.last_end);
      if (u_apb.last_end != longint'(INIT_CYCLES) + 3)
        tb_fail($sformatf(
                "flow-table read from cycle %0d completed in cycle %0d, expected %0d",
                u_apb.last_start,
                u_apb.last_end,
                INIT_CYCLES + 3
                ));
    end
  join
  $display("measured: descriptor offered from cycle 1, transferred in cycle %0d",
           table_first_enqueue);
  if (table_first_enqueue != longint'(INIT_CYCLES))
    tb_fail($sformatf(
            "first enqueue transfer in cycle %0d, not %0d", table_first_enqueue, INIT_CYCLES));
  write_ok(ADDR_FLOW + 18'(4 * flow), flow_word(1, 1, 512));
  for (int unsigned i = 0; i < 4; i++) u_fabric.send_any(flow, 64);
  wait_cycles(200);
endtask

// Kinds of flow-table write made while a descriptor of the flow waits
localparam int unsigned WAIT_WEIGHT = 0;
localparam int unsigned WAIT_CLASS = 1;
localparam int unsigned WAIT_DISABLE = 2;

// Flows of the waiting-descriptor tests
int unsigned wait_flow = 0;
int unsigned wait_rival = 0;
int unsigned wait_filler = 0;
int unsigned wait_fill_a = 0;
int unsigned wait_fill_b = 0;

function automatic string wait_kind_text(int unsigned kind);
  case (kind)
    WAIT_WEIGHT: return "weight change";
    WAIT_CLASS: return "class change";
    default: return "disable";
  endcase
endfunction

// Word that the test writes to the waiting flow
function automatic logic [31:0] wait_word(int unsigned kind);
  case (kind)
    WAIT_WEIGHT: return flow_word(1, 0, 1024);
    WAIT_CLASS: return flow_word(1, 2, 256);
    default: return flow_word(0, 0, 256);
  endcase
endfunction

// Fill the buffer exactly with the MAC and the buffer manager held and every
// transmit and discard credit used, so that no descriptor can be admitted
task automatic block_admission();
  use_tx_credits(wait_filler);
  u_bufmgr.hold = 1;
  fill_to(corner_full_mark, wait_fill_a, wait_fill_b);
  while (disc_credits_free() != 0) begin
    u_fabric.send_any(($urandom % 2 == 0) ? wait_fill_a : wait_fill_b, 9216);
    wait_cycles(30);
  end
  fill_to(NUM_CELLS, wait_fill_a, wait_fill_b);
  wait_cycles(40);
  if (u_scoreboard.model.occupancy != NUM_CELLS)
    tb_fail($sformatf(
            "cycle=%0d buffer not held full: %0d cells", now_cycle(), u_scoreboard.model.occupancy
            ));
  tb_note($sformatf("cycle %0d: buffer full, admission blocked", now_cycle()));
endtask

// A descriptor of the flow waits for more than eight slots, then the write
task automatic waiting_long(int unsigned kind);
  bit slverr;
  logic [31:0] data;
  longint sent_cycle;
  write_ok(ADDR_STATUS, 2);
  block_admission();
  u_fabric.send_any(wait_flow, 300);
  sent_cycle = u_scoreboard.last_enqueue;
  wait_cycles(40);
  if (u_scoreboard.model.input_queue.size() != 1)
    tb_fail($sformatf(
            "cycle=%0d %0d descriptors wait, expected 1",
            now_cycle(),
            u_scoreboard.model.input_queue.size()
            ));
  write_reg(ADDR_FLOW + 18'(4 * wait_flow), wait_word(kind), slverr);
  tb_note($sformatf(
          "%s of flow %0d in cycle %0d, its descriptor waiting since cycle %0d (%0d slots): %s",
          wait_kind_text(
              kind
          ),
          wait_flow,
          u_apb.last_end,
          sent_cycle,
          (u_apb.last_end - sent_cycle) / 2,
          slverr ? "refused" : "accepted"
          ));
  if (kind == WAIT_WEIGHT && slverr) tb_fail("weight change with a descriptor waiting refused");
  if (kind != WAIT_WEIGHT && !slverr)
    tb_fail($sformatf("%s with a descriptor waiting accepted", wait_kind_text(kind)));
  read_reg(ADDR_STATUS, data);
  if (data[1] != (kind != WAIT_WEIGHT))
    tb_fail($sformatf("STATUS.ERROR %0b after the %s", data[1], wait_kind_text(kind)));

  // Later packets of the flow, then let everything drain
  for (int unsigned i = 0; i < 3; i++) u_fabric.send_any(wait_flow, 64 + 100 * i);
  u_fabric.send_any(wait_rival, 200);
  wait_cycles(40);
  drain_all();
  write_ok(ADDR_STATUS, 2);
endtask

// The write completes in cycle w = S(j) + 1 and the flow's descriptor
// transfers in cycle w - offset. Offsets 3 and more fall before S(j) - 1, so
// the descriptor waits under the old entry.
task automatic waiting_boundary(int unsigned kind, int unsigned offset);
  longint write_end;
  longint transfer;
  bit slverr;
  bit aborted;
  bit late_entry;
  int unsigned flow_handle;
  int unsigned rival_handle;
  int flow_position;
  int rival_position;
  int unsigned class2_before;
  int unsigned disabled_before;
  logic [31:0] data;

  // Restore the flow while it is idle, keep both flows waiting behind a held MAC
  write_ok(ADDR_FLOW + 18'(4 * wait_flow), flow_word(1, 0, 256));
  use_tx_credits(wait_filler);
  u_scoreboard.keep_log = 1;
  u_scoreboard.tx_log.delete();
  class2_before = u_scoreboard.model.transmitted[2];
  disabled_before = u_scoreboard.reason_count[REASON_DISABLED_FLOW];
  rival_handle = pool.next_free();
  u_fabric.send(wait_rival, 200, rival_handle);
  wait_cycles(20);

  // Place the access phase three cycles before the second cycle of a slot
  write_end = table_cycle + 24;
  if ((write_end - longint'(INIT_CYCLES)) % 2 == 0) write_end++;
  transfer = write_end - longint'(offset);
  fork
    begin
      wait_table_cycle(write_end - 4);
      u_apb.access(1, ADDR_FLOW + 18'(4 * wait_flow), wait_word(kind), 4'hF, data, slverr, aborted);
    end
    begin
      wait_table_cycle(transfer - 1);
      flow_handle = pool.next_free();
      u_fabric.send(wait_flow, 100, flow_handle);
    end
  join
  if (u_apb.last_end != write_end || u_scoreboard.last_enqueue != transfer)
    tb_fail($sformatf(
            "cycle=%0d write planned to complete in cycle %0d and transfer in %0d, seen %0d and %0d",
            now_cycle(),
            write_end,
            transfer,
            u_apb.last_end,
            u_scoreboard.last_enqueue
            ));

  // Transfers from S(j) - 1 on take the new entry and are not counted
  late_entry = offset <= 2;
  tb_note($sformatf(
          "%s completes in cycle %0d, transfer in cycle %0d (w - %0d): %s",
          wait_kind_text(
              kind
          ),
          write_end,
          transfer,
          offset,
          slverr ? "refused" : "accepted"
          ));
  if (kind != WAIT_WEIGHT && slverr == late_entry)
    tb_fail($sformatf(
            "%s with a transfer in cycle w - %0d %s",
            wait_kind_text(
                kind
            ),
            offset,
            slverr ? "refused" : "accepted"
            ));
  if (kind == WAIT_WEIGHT && slverr) tb_fail("weight change refused");
  wait_cycles(40);
  drain_all();
  u_scoreboard.keep_log = 0;

  // The rival finishes at 51200; the flow at 25600 with the old weight, 102400 with the new.
  // A transfer from S(j) - 3 on is admitted and stamped in slot j + 2 or later,
  // which takes the new weight.
  case (kind)
    WAIT_WEIGHT: begin
      flow_position  = -1;
      rival_position = -1;
      foreach (u_scoreboard.tx_log[i]) begin
        if (u_scoreboard.tx_log[i] == flow_handle) flow_position = i;
        if (u_scoreboard.tx_log[i] == rival_handle) rival_position = i;
      end
      if (flow_position < 0 || rival_position < 0 || (flow_position > rival_position) != (offset <= 4))
        tb_fail($sformatf(
                "weight change with a transfer in w - %0d: expected the %s weight",
                offset,
                (offset <= 4) ? "new" : "old"
                ));
    end
    WAIT_CLASS: begin
      if ((u_scoreboard.model.transmitted[2] != class2_before) != late_entry)
        tb_fail($sformatf(
                "class change with a transfer in w - %0d: descriptor sent in class %s",
                offset,
                late_entry ? "0" : "2"
                ));
    end
    default: begin
      if ((u_scoreboard.reason_count[REASON_DISABLED_FLOW] != disabled_before) != late_entry)
        tb_fail($sformatf(
                "disable with a transfer in w - %0d: descriptor %s",
                offset,
                late_entry ? "transmitted" : "discarded as DISABLED_FLOW"
                ));
    end
  endcase
  write_ok(ADDR_STATUS, 2);
endtask

// Class change, disable or weight change of a flow with a descriptor waiting
task automatic test_waiting(int unsigned kind);  /*verilator no_inline_task*/
  wait_init();
  write_ok(ADDR_CTRL, 1);
  write_ok(ADDR_BUCKET_SHIFT, 14);
  wait_flow   = fresh_flow();
  wait_rival  = fresh_flow();
  wait_filler = fresh_flow();
  wait_fill_a = fresh_flow();
  wait_fill_b = fresh_flow();
  write_ok(ADDR_FLOW + 18'(4 * wait_flow), flow_word(1, 0, 256));
  write_ok(ADDR_FLOW + 18'(4 * wait_rival), flow_word(1, 0, 256));
  write_ok(ADDR_FLOW + 18'(4 * wait_filler), flow_word(1, 1, 256));
  write_ok(ADDR_FLOW + 18'(4 * wait_fill_a), flow_word(1, 3, 256));
  write_ok(ADDR_FLOW + 18'(4 * wait_fill_b), flow_word(1, 1, 300));
  u_mac.paced = 0;
  u_mac.stall_permille = 0;
  u_bufmgr.busy_permille = 0;

  // Long wait behind a full buffer
  tb_note($sformatf("%s while a descriptor waits behind a full buffer", wait_kind_text(kind)));
  waiting_long(kind);

  // Transfers from S(j) - 4 to S(j) + 1 around a write that completes in S(j) + 1
  for (int offset = 5; offset >= 0; offset--) begin
    if (kind != WAIT_WEIGHT) write_ok(ADDR_FLOW + 18'(4 * wait_flow), flow_word(1, 0, 256));
    waiting_boundary(kind, offset);
  end
  finish_test();
endtask

// Two flow-table writes complete at least three slots apart. The next access
// phase begins two or three cycles after a completion, and the access must
// complete in the second cycle of a slot three or four cycles later.
localparam longint CLOSE_SPACING = 6;
localparam int unsigned CLOSE_BURST = 6;
localparam int unsigned CLOSE_ROUNDS = 40;
localparam int unsigned CLOSE_PATTERNS = 5;

// Write patterns of one burst
localparam int unsigned CLOSE_ONE_FLOW = 0;
localparam int unsigned CLOSE_LOW_PAIR = 1;
localparam int unsigned CLOSE_HIGH_PAIR = 2;
localparam int unsigned CLOSE_MIXED = 3;
localparam int unsigned CLOSE_REFUSED = 4;

// Flows of the test, two in each of classes 0 and 1 and one in every other class
int unsigned close_flows[$];
int unsigned close_class[$];
int unsigned close_weight[$];
int unsigned close_limit = 0;

// Spacing reached between accepted writes to flows that hold packets
longint close_min_spacing = -1;
int unsigned close_pairs = 0;
int unsigned close_pairs_one_flow = 0;
int unsigned close_pairs_one_class = 0;
int unsigned close_pairs_other = 0;
int unsigned close_refused = 0;
int unsigned close_served_rounds[CLOSE_PATTERNS];
int unsigned close_served_flows = 0;

function automatic string close_pattern_text(int unsigned pattern);
  case (pattern)
    CLOSE_ONE_FLOW: return "one flow";
    CLOSE_LOW_PAIR: return "two flows of class 0";
    CLOSE_HIGH_PAIR: return "two flows of class 1";
    CLOSE_MIXED: return "mixed flows";
    default: return "with refused class changes";
  endcase
endfunction

function automatic string close_style_text(bit back_to_back);
  if (back_to_back) return "back to back";
  return "idle cycle between";
endfunction

// Index of the flow written by one write of a burst
function automatic int unsigned close_pick(int unsigned pattern, int unsigned write);
  case (pattern)
    CLOSE_ONE_FLOW: return 0;
    CLOSE_LOW_PAIR: return write % 2;
    CLOSE_HIGH_PAIR: return 2 + write % 2;
    CLOSE_MIXED: return $urandom % close_flows.size();
    default: return write % 2;
  endcase
endfunction

// New inverse weight, different from the current one
function automatic int unsigned close_new_weight(int unsigned index);
  int unsigned weight;
  do weight = 64 + $urandom % (close_limit / 2); while (weight == close_weight[index]);
  return weight;
endfunction

// Wait until every flow of the burst holds a few packets
task automatic close_wait_backlog(int unsigned indices[$]);
  longint start;
  bit short;
  start = now_cycle();
  do begin
    short = 0;
    foreach (indices[i]) if (u_scoreboard.model.flow_count[close_flows[indices[i]]] < 4) short = 1;
    if (short) @(posedge clk);
    if (now_cycle() - start > 5000)
      tb_fail($sformatf("cycle=%0d burst flows not backlogged for 5000 cycles", now_cycle()));
  end while (short);
endtask

// One burst of writes, with or without an idle cycle between accesses
task automatic close_round(int unsigned round, int unsigned pattern, bit back_to_back);
  int unsigned indices[$];
  logic [17:0] addresses[$];
  logic [31:0] words[$];
  bit refused[$];
  bit aborted;
  bit slverr;
  bit planned_refusal[$];
  longint starts[$];
  longint ends[$];
  longint first_slot;
  longint spacing;
  logic [31:0] data;
  int unsigned index;
  int unsigned served;

  // Plan the writes
  for (int unsigned write = 0; write < CLOSE_BURST; write++) begin
    index = close_pick(pattern, write);
    indices.push_back(index);
    addresses.push_back(ADDR_FLOW + 18'(4 * close_flows[index]));
    planned_refusal.push_back(pattern == CLOSE_REFUSED && write % 3 == 2);
    if (planned_refusal[write]) begin
      words.push_back(flow_word(1, (close_class[index] + 2) % NUM_CLASSES, close_weight[index]));
    end else begin
      close_weight[index] = close_new_weight(index);
      words.push_back(flow_word(1, close_class[index], close_weight[index]));
    end
  end
  close_wait_backlog(indices);

  // Issue the burst
  if (back_to_back) begin
    u_apb.write_burst(addresses, words, refused, aborted);
    if (aborted) tb_fail($sformatf("cycle=%0d burst cut by reset", now_cycle()));
  end else begin
    foreach (addresses[i]) begin
      u_apb.access(1, addresses[i], words[i], 4'hF, data, slverr, aborted);
      if (aborted) tb_fail($sformatf("cycle=%0d burst cut by reset", now_cycle()));
      refused.push_back(slverr);
    end
  end
  for (int unsigned i = CLOSE_BURST; i > 0; i--) begin
    starts.push_back(u_apb.access_starts[u_apb.access_starts.size()-i]);
    ends.push_back(u_apb.access_ends[u_apb.access_ends.size()-i]);
  end

  // Check each completion cycle and the spacing of each pair
  foreach (ends[i]) begin
    if (refused[i] != planned_refusal[i])
      tb_fail($sformatf(
              "cycle=%0d write %0d of flow %0d %s",
              ends[i],
              i,
              close_flows[indices[i]],
              refused[i] ? "refused" : "accepted"
              ));
    if (ends[i] - starts[i] < 3 || ends[i] - starts[i] > 4 ||
        (ends[i] - longint'(INIT_CYCLES)) % 2 != 1)
      tb_fail($sformatf(
              "cycle=%0d flow-table write from cycle %0d completed outside a + 3 or a + 4 %s",
              ends[i],
              starts[i],
              "in the second cycle of a slot"
              ));
    if (i == 0) continue;
    spacing = ends[i] - ends[i-1];
    if (spacing != CLOSE_SPACING)
      tb_fail($sformatf(
              "cycle=%0d write %0d completed %0d cycles after the previous one, expected %0d",
              ends[i],
              i,
              spacing,
              CLOSE_SPACING
              ));
    if (refused[i] || refused[i-1]) continue;
    close_pairs++;
    if (close_min_spacing < 0 || spacing < close_min_spacing) close_min_spacing = spacing;
    if (indices[i] == indices[i-1]) close_pairs_one_flow++;
    else if (close_class[indices[i]] == close_class[indices[i-1]]) close_pairs_one_class++;
    else close_pairs_other++;
  end
  foreach (refused[i]) if (refused[i]) close_refused++;

  // Count the written flows removed and restamped during the burst
  first_slot = (ends[0] - 1 - longint'(INIT_CYCLES)) / 2;
  served = 0;
  foreach (indices[i]) begin
    bit seen;
    seen = 0;
    for (int unsigned k = 0; k < i; k++) if (indices[k] == indices[i]) seen = 1;
    if (seen) continue;
    if (u_scoreboard.model.flow_count[close_flows[indices[i]]] == 0)
      tb_fail(
          $sformatf(
          "cycle=%0d flow %0d holds no packet after the burst", now_cycle(), close_flows[indices[i]]
          ));
    if (u_scoreboard.model.removed_slot[close_flows[indices[i]]] >= first_slot) served++;
  end
  close_served_flows += served;
  if (served != 0) close_served_rounds[pattern]++;
  tb_note($sformatf(
          "round %0d, %s, %s: writes complete from cycle %0d, %0d written flows restamped",
          round,
          close_pattern_text(
              pattern
          ),
          close_style_text(
              back_to_back
          ),
          ends[0],
          served
          ));
endtask

// Bursts of flow-table writes at the closest spacing to backlogged flows under overload
task automatic test_flow_table_close_writes();  /*verilator no_inline_task*/
  int unsigned flow;
  int unsigned class_id;
  int unsigned pattern;

  wait_init();
  write_ok(ADDR_CTRL, 1);
  for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
    write_ok(ADDR_BUCKET_SHIFT + 18'(8 * c), 16);
    write_ok(ADDR_DELAY_BOUND + 18'(8 * c), (c == 0) ? 0 : $urandom % 4000);
  end
  close_limit = weight_limit(16);

  // Two flows in each of classes 0 and 1, one in every other class
  for (int unsigned i = 0; i < NUM_CLASSES + 2; i++) begin
    class_id = (i < 4) ? i / 2 : i - 2;
    flow = fresh_flow();
    close_flows.push_back(flow);
    close_class.push_back(class_id);
    close_weight.push_back(256 + $urandom % (close_limit / 4));
    write_ok(ADDR_FLOW + 18'(4 * flow), flow_word(1, class_id, close_weight[i]));
    u_fabric.flows.push_back(flow);
    u_fabric.shares.push_back((i < 4) ? 4 : 1);
  end

  // Fill the buffer to the full mark behind a held MAC
  u_fabric.length_mode = 2;
  u_fabric.min_length = 64;
  u_fabric.max_length = 160;
  u_fabric.load_percent = 200;
  u_fabric.burst_mean = 2;
  u_bufmgr.busy_permille = 0;
  u_mac.hold = 1;
  u_fabric.running = 1;
  tb_note($sformatf(
          "%0d flows, filling %0d cells behind a held MAC", close_flows.size(), corner_full_mark));
  while (u_scoreboard.model.occupancy < corner_full_mark) wait_cycles(100);
  tb_note($sformatf("cycle %0d: full mark reached, MAC released", now_cycle()));

  // Line rate with short stalls, so that departures and pushouts restamp the flows
  u_mac.paced = 1;
  u_mac.stall_permille = 5;
  u_mac.max_stall = 20;
  u_mac.hold = 0;
  wait_cycles(500);

  // Bursts with and without an idle cycle, a few slots apart
  for (int unsigned round = 0; round < CLOSE_ROUNDS; round++) begin
    pattern = (round / 2) % CLOSE_PATTERNS;
    close_round(round, pattern, round % 2 == 1);
    wait_cycles(20 + $urandom % 120);
  end

  $display(
      "measured: smallest spacing of accepted flow-table writes %0d cycles (%0d slots), bound %0d",
      close_min_spacing, close_min_spacing / 2, CLOSE_SPACING);
  $display(
      "measured: %0d pairs at that spacing, %0d on one flow, %0d on two flows of one class, %s",
      close_pairs, close_pairs_one_flow, close_pairs_one_class,
      $sformatf("%0d on flows of two classes", close_pairs_other));
  $display("measured: %0d refused class changes, %0d written flows restamped during their burst",
           close_refused, close_served_flows);
  for (int unsigned p = 0; p < CLOSE_PATTERNS; p++)
    $display(
        "measured: %s, %0d of %0d rounds with a written flow restamped",
        close_pattern_text(
            p
        ),
        close_served_rounds[p],
        CLOSE_ROUNDS / CLOSE_PATTERNS
    );
  $display("measured: %0d transmitted, %0d discarded, %0d full and %0d threshold pushouts",
           u_scoreboard.tx_count, u_scoreboard.disc_count, u_scoreboard.reason_count[0],
           u_scoreboard.reason_count[1]);

  // Fail unless the run reached the corner
  if (close_min_spacing < 0 || close_min_spacing > CLOSE_SPACING)
    tb_fail($sformatf(
            "smallest spacing of accepted writes %0d cycles, expected %0d",
            close_min_spacing,
            CLOSE_SPACING
            ));
  if (close_pairs_one_flow == 0 || close_pairs_one_class == 0)
    tb_fail("no close pair on one flow or on two flows of one class");
  for (int unsigned p = 0; p < CLOSE_PATTERNS; p++)
    if (close_served_rounds[p] == 0)
      tb_fail($sformatf("no written flow restamped during a burst %s", close_pattern_text(p)));
  u_fabric.running = 0;
  u_mac.paced = 0;
  finish_test();
endtask

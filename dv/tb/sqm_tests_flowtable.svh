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

// Flow-table reads and unchanged writes every 1000 cycles under 64-byte overload
task automatic test_flow_table_load();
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
        flow = flow_ids[(i/4)%flow_ids.size()];
        table_access(1, flow, enabled_words[(i/4)%flow_ids.size()], data);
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

task automatic test_flow_table_first_cycle();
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
  tb_note("read in the first cycle after a reset");
  reset_block(4 + $urandom % 8);
  first_cycle_round(0, flow, flow, 0);
  write_ok(ADDR_FLOW + 18'(4 * flow), flow_word(1, 1, 512));
  for (int unsigned i = 0; i < 4; i++) u_fabric.send_any(flow, 64);
  wait_cycles(200);
  finish_test();
endtask

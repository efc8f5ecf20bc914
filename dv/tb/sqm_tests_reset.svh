// Slushy-QM reset tests

// Accesses started in cycle 0, the first cycle after a reset
localparam int unsigned FIRST_REGISTER_WRITE = 0;
localparam int unsigned FIRST_REGISTER_READ = 1;
localparam int unsigned FIRST_TABLE_WRITE = 2;
localparam int unsigned FIRST_TABLE_READ = 3;
localparam int unsigned FIRST_KINDS = 4;

// Cycle of the first APB completion and of the first enqueue transfer after a reset
longint reset_cycle = 0;
longint reset_apb_done = -1;
longint reset_first_enqueue = -1;

always @(posedge clk) begin
  if (!rst_n) begin
    reset_cycle = 0;
    reset_apb_done = -1;
    reset_first_enqueue = -1;
  end else begin
    if (psel && penable && pready && reset_apb_done < 0) reset_apb_done = reset_cycle;
    if (enq_valid && enq_ready && reset_first_enqueue < 0) reset_first_enqueue = reset_cycle;
    reset_cycle++;
  end
end

function automatic string first_kind_text(int unsigned kind);
  case (kind)
    FIRST_REGISTER_WRITE: return "CTRL write";
    FIRST_REGISTER_READ: return "THRESHOLD read";
    FIRST_TABLE_WRITE: return "flow-table write";
    default: return "flow-table read";
  endcase
endfunction

// Raise enqueue valid in cycle 0 through the fabric's own handshake state
task automatic present_in_first_cycle(int unsigned flow);
  int unsigned handle;
  handle = pool.next_free();
  if (!pool.claim(handle)) tb_fail($sformatf("handle 0x%05h is already in flight", handle));
  u_fabric.pending = 1;
  u_fabric.o_enq_valid = 1;
  u_fabric.o_enq_flow = 14'(flow);
  u_fabric.o_enq_length = 14'(64 + $urandom % 1000);
  u_fabric.o_enq_handle = 20'(handle);
endtask

// Release reset and start one access in cycle 0
// The access starts 1 ps after the releasing edge, because the BFMs drop
// their outputs on that edge while they still see reset low.
task automatic release_with_access(int unsigned kind, int unsigned flow, int unsigned low_cycles,
                                   output logic [31:0] data, output bit slverr);
  bit aborted;
  @(posedge clk);
  rst_n <= 0;
  repeat (low_cycles) @(posedge clk);
  rst_n <= 1;
  #1;
  if (u_scoreboard.cycle != 0)
    tb_fail($sformatf("access started in cycle %0d after reset", u_scoreboard.cycle));
  if (kind == FIRST_REGISTER_WRITE || kind == FIRST_REGISTER_READ) present_in_first_cycle(flow);
  case (kind)
    FIRST_REGISTER_WRITE: u_apb.access(1, ADDR_CTRL, 1, 4'hF, data, slverr, aborted);
    FIRST_REGISTER_READ: u_apb.access(0, ADDR_THRESHOLD, 0, 4'h0, data, slverr, aborted);
    FIRST_TABLE_WRITE:
    u_apb.access(1, ADDR_FLOW + 18'(4 * flow), flow_word(1, 0, 256), 4'hF, data, slverr, aborted);
    default: u_apb.access(0, ADDR_FLOW + 18'(4 * flow), 0, 4'h0, data, slverr, aborted);
  endcase
  if (aborted) tb_fail("access of the first cycle cut by reset");
endtask

// Check the completion cycle of the first access and of the first enqueue
task automatic check_first_cycle(int unsigned kind, bit slverr);
  longint expected;
  expected = (kind == FIRST_TABLE_WRITE || kind == FIRST_TABLE_READ) ? longint'(INIT_CYCLES) + 3 : 1;
  $display("measured: %s with setup phase in cycle 0 completed in cycle %0d", first_kind_text(kind
           ), reset_apb_done);
  if (reset_apb_done != expected)
    tb_fail($sformatf(
            "%s with setup phase in cycle 0 completed in cycle %0d, expected %0d",
            first_kind_text(
                kind
            ),
            reset_apb_done,
            expected
            ));
  if (slverr) tb_fail($sformatf("%s of the first cycle refused", first_kind_text(kind)));
  if (kind == FIRST_TABLE_WRITE || kind == FIRST_TABLE_READ) return;

  // Descriptor held valid from cycle 0 transfers in the first cycle after the sweep
  while (reset_first_enqueue < 0 && reset_cycle < longint'(INIT_CYCLES) + 20) @(posedge clk);
  $display("measured: descriptor valid from cycle 0 transferred in cycle %0d", reset_first_enqueue);
  if (reset_first_enqueue != longint'(INIT_CYCLES))
    tb_fail($sformatf(
            "descriptor valid from cycle 0 transferred in cycle %0d, expected %0d",
            reset_first_enqueue,
            INIT_CYCLES
            ));
endtask

// Resets under traffic, each followed by an access in its first cycle
task automatic test_reset_first_cycle();  /*verilator no_inline_task*/
  int unsigned rounds;
  int unsigned kind;
  int unsigned flow;
  logic [31:0] data;
  bit slverr;
  rounds = $test$plusargs("resets=") ? reset_count : 2 * FIRST_KINDS;
  basic_setup(32, 20000);
  for (int unsigned round = 0; round < rounds; round++) begin
    kind = (round + seed) % FIRST_KINDS;

    // Traffic with stalled outputs, so that packets are buffered and queued
    u_fabric.load_percent = 80 + $urandom % 100;
    random_stalls(1, 1);
    u_fabric.running = 1;
    reads_on = 1;
    if (round == 0) wait_cycles(2000 + $urandom % 6000);
    else run_traffic(packets / (rounds + 1));
    u_fabric.running = 1;

    // Hold the MAC until packets are buffered behind the transmit queue
    u_mac.hold = 1;
    u_bufmgr.hold = $urandom % 2;
    for (int unsigned held = 0; held < 20000; held++) begin
      if (u_scoreboard.model.buffered_packets() != 0) break;
      @(posedge clk);
    end
    wait_cycles($urandom % 200);
    reads_on = 0;
    u_fabric.running = 0;
    while (psel) @(posedge clk);
    tb_note($sformatf(
            "reset %0d at cycle %0d with %0d packets buffered, then a %s in cycle 0",
            round + 1,
            now_cycle(),
            u_scoreboard.model.buffered_packets(),
            first_kind_text(
                kind
            )
            ));

    // Reset, then the access of the first cycle
    clear_setup();
    flow = fresh_flow();
    release_with_access(kind, flow, 1 + $urandom % 20, data, slverr);
    u_mac.hold = 0;
    u_bufmgr.hold = 0;
    if (kind == FIRST_REGISTER_READ) write_ok(ADDR_CTRL, 1);
    check_first_cycle(kind, slverr);

    // Configure again after the sweep
    // The flow enabled in cycle 0 is disabled while the bucket shifts are
    // written, because a shift cannot be lowered under an enabled flow.
    wait_init();
    if (kind == FIRST_TABLE_WRITE || kind == FIRST_TABLE_READ) write_ok(ADDR_CTRL, 1);
    if (kind == FIRST_TABLE_WRITE) write_ok(ADDR_FLOW + 18'(4 * flow), flow_word(0, 0, 256));
    setup_classes(20000);
    setup_flows(32, NUM_CLASSES, 1000);

    // Send traffic on the flow enabled in cycle 0 too
    if (kind == FIRST_TABLE_WRITE) begin
      write_ok(ADDR_FLOW + 18'(4 * flow), flow_word(
               1, 0, draw_weight(weight_limit(class_shift[0]), 0)));
      flow_ids.push_back(flow);
      u_fabric.flows.push_back(flow);
      u_fabric.shares.push_back(draw_weight(1000, 0));
    end
  end
  random_stalls(1, 1);
  run_traffic(packets);
  finish_test();
endtask

// Gate-level testbench of sqm_top

`timescale 1ns / 1ps

module tb_gate;

  parameter integer NUM_FLOWS = 1024;
  parameter integer NUM_CELLS = 2048;
  parameter integer NUM_DELAY_CLASSES = 2;
  parameter integer BUCKETS_PER_ZONE = 1024;

  localparam integer INIT_CYCLES = (NUM_FLOWS > NUM_CELLS) ? NUM_FLOWS : NUM_CELLS;
  localparam integer RESET_CYCLES = 8;
  localparam integer MAX_CYCLES = INIT_CYCLES + 4000;
  localparam real HALF_PERIOD = 1.302;

  // Inputs change this long after the rising edge, so that the zero-delay
  // netlist never sees an input move on the edge that samples it.
  localparam real DRIVE_DELAY = 0.2;

  // Registers
  localparam [17:0] ADDR_ID = 18'h0_0000;
  localparam [17:0] ADDR_CTRL = 18'h0_0004;
  localparam [17:0] ADDR_STATUS = 18'h0_0008;
  localparam [17:0] ADDR_PARAMS = 18'h0_000C;
  localparam [17:0] ADDR_OCCUPANCY = 18'h0_001C;
  localparam [17:0] ADDR_DELAY_BOUND = 18'h0_0080;
  localparam [17:0] ADDR_BUCKET_SHIFT = 18'h0_0084;
  localparam [17:0] ADDR_ADMITTED = 18'h0_0100;
  localparam [17:0] ADDR_TRANSMITTED = 18'h0_0104;
  localparam [17:0] ADDR_DISCARD_LENGTH = 18'h0_0110;
  localparam [17:0] ADDR_DISCARD_UNKNOWN = 18'h0_0300;
  localparam [17:0] ADDR_FLOW = 18'h1_0000;

  // Flows of the test
  localparam integer FLOW_FILL = 5;
  localparam integer FLOW_A = 10;
  localparam integer FLOW_B = 11;
  localparam integer FLOW_C = 20;
  localparam integer FLOW_UNKNOWN = 2000;
  localparam integer WEIGHT_A = 256;
  localparam integer WEIGHT_B = 600;
  localparam integer BOUND_C = 100000;

  reg clk = 0;
  reg rst_n = 0;
  reg enq_valid = 0;
  reg [13:0] enq_flow = 0;
  reg [13:0] enq_length = 0;
  reg [19:0] enq_handle = 0;
  reg tx_ready = 0;
  reg disc_ready = 1;
  reg psel = 0;
  reg penable = 0;
  reg pwrite = 0;
  reg [17:0] paddr = 0;
  reg [31:0] pwdata = 0;
  reg [3:0] pstrb = 0;
  wire enq_ready;
  wire tx_valid;
  wire [19:0] tx_handle;
  wire [13:0] tx_length;
  wire [13:0] tx_flow;
  wire [2:0] tx_class;
  wire disc_valid;
  wire [19:0] disc_handle;
  wire [13:0] disc_length;
  wire [13:0] disc_flow;
  wire [2:0] disc_class;
  wire [2:0] disc_reason;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  always #(HALF_PERIOD) clk = !clk;

  sqm_top u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_enq_valid(enq_valid),
      .o_enq_ready(enq_ready),
      .i_enq_flow(enq_flow),
      .i_enq_length(enq_length),
      .i_enq_handle(enq_handle),
      .o_tx_valid(tx_valid),
      .i_tx_ready(tx_ready),
      .o_tx_handle(tx_handle),
      .o_tx_length(tx_length),
      .o_tx_flow(tx_flow),
      .o_tx_class(tx_class),
      .o_disc_valid(disc_valid),
      .i_disc_ready(disc_ready),
      .o_disc_handle(disc_handle),
      .o_disc_length(disc_length),
      .o_disc_flow(disc_flow),
      .o_disc_class(disc_class),
      .o_disc_reason(disc_reason),
      .i_psel(psel),
      .i_penable(penable),
      .i_pwrite(pwrite),
      .i_paddr(paddr),
      .i_pwdata(pwdata),
      .i_pstrb(pstrb),
      .i_pprot(3'b000),
      .o_prdata(prdata),
      .o_pready(pready),
      .o_pslverr(pslverr)
  );

  // Run state
  integer cycle = 0;
  reg in_reset = 1;
  reg check_known = 0;
  integer errors = 0;
  integer tx_seen = 0;
  integer disc_seen = 0;
  integer tx_expected = 0;
  integer disc_expected = 0;
  reg [19:0] expected_tx_handle[0:63];
  reg [13:0] expected_tx_length[0:63];
  reg [13:0] expected_tx_flow[0:63];
  reg [2:0] expected_tx_class[0:63];
  reg [19:0] expected_disc_handle[0:7];
  reg [13:0] expected_disc_length[0:7];
  reg [13:0] expected_disc_flow[0:7];
  reg [2:0] expected_disc_class[0:7];
  reg [2:0] expected_disc_reason[0:7];

  task fail(input string message);
    begin
      $display("FAIL gate cycle=%0d %0s", cycle, message);
      $fflush;
      $fatal(1, "gate-level test failed");
    end
  endtask

  // Flush every line, because the run script pipes the output through tee
  task note(input string message);
    begin
      $display("[cycle %0d] %0s", cycle, message);
      $fflush;
    end
  endtask

  // Count cycles from the first one that samples i_rst_n high
  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // Check the outputs in the middle of every cycle
  always @(negedge clk) begin
    if (check_known) begin
      if (^{enq_ready, tx_valid, disc_valid, pready, pslverr} === 1'bx)
        fail($sformatf(
             "control output unknown: enq_ready=%b tx_valid=%b disc_valid=%b pready=%b pslverr=%b",
             enq_ready,
             tx_valid,
             disc_valid,
             pready,
             pslverr
             ));
      if (in_reset && (enq_ready || tx_valid || disc_valid || pready))
        fail("a ready or valid output is high during reset");
      if (!in_reset && cycle < INIT_CYCLES && (enq_ready || tx_valid || disc_valid))
        fail("a stream is active during the initialization sweep");
      if (tx_valid && ^{tx_handle, tx_length, tx_flow, tx_class} === 1'bx)
        fail("transmit payload unknown while o_tx_valid is high");
      if (disc_valid && ^{disc_handle, disc_length, disc_flow, disc_class, disc_reason} === 1'bx)
        fail("discard payload unknown while o_disc_valid is high");
      if (psel && penable && pready && !pwrite && ^prdata === 1'bx)
        fail("read data unknown at the end of an APB read");
    end
    if (cycle > MAX_CYCLES) fail("run exceeded its cycle limit");
  end

  // Compare every transmit transfer in order
  always @(negedge clk) begin
    if (!in_reset && tx_valid === 1'b1 && tx_ready) begin
      if (tx_seen >= tx_expected)
        fail($sformatf("unexpected transmit of handle 0x%05h", tx_handle));
      if (tx_handle !== expected_tx_handle[tx_seen] || tx_length !== expected_tx_length[tx_seen] ||
          tx_flow !== expected_tx_flow[tx_seen] || tx_class !== expected_tx_class[tx_seen])
        fail($sformatf(
             "transmit %0d: expected handle 0x%05h length %0d flow %0d class %0d, seen 0x%05h %0d %0d %0d",
             tx_seen,
             expected_tx_handle[tx_seen],
             expected_tx_length[tx_seen],
             expected_tx_flow[tx_seen],
             expected_tx_class[tx_seen],
             tx_handle,
             tx_length,
             tx_flow,
             tx_class
             ));
      $display("[cycle %0d] transmit %0d: handle 0x%05h length %0d flow %0d class %0d", cycle,
               tx_seen, tx_handle, tx_length, tx_flow, tx_class);
      $fflush;
      tx_seen = tx_seen + 1;
    end
  end

  // Compare every discard transfer in order
  always @(negedge clk) begin
    if (!in_reset && disc_valid === 1'b1 && disc_ready) begin
      if (disc_seen >= disc_expected)
        fail($sformatf("unexpected discard of handle 0x%05h", disc_handle));
      if (disc_handle !== expected_disc_handle[disc_seen] ||
          disc_length !== expected_disc_length[disc_seen] ||
          disc_flow !== expected_disc_flow[disc_seen] ||
          disc_class !== expected_disc_class[disc_seen] ||
          disc_reason !== expected_disc_reason[disc_seen])
        fail($sformatf(
             "discard %0d: expected handle 0x%05h flow %0d class %0d reason %0d, seen 0x%05h %0d %0d %0d",
             disc_seen,
             expected_disc_handle[disc_seen],
             expected_disc_flow[disc_seen],
             expected_disc_class[disc_seen],
             expected_disc_reason[disc_seen],
             disc_handle,
             disc_flow,
             disc_class,
             disc_reason
             ));
      $display("[cycle %0d] discard %0d: handle 0x%05h flow %0d reason %0d", cycle, disc_seen,
               disc_handle, disc_flow, disc_reason);
      $fflush;
      disc_seen = disc_seen + 1;
    end
  end

  // Run one APB access and check when it completes
  task apb_access(input write, input [17:0] address, input [31:0] data, output [31:0] read_data,
                  output slverr);
    integer start;
    integer limit;
    begin
      @(posedge clk);
      #(DRIVE_DELAY);
      psel = 1;
      penable = 0;
      pwrite = write;
      paddr = address;
      pwdata = write ? data : 32'h0;
      pstrb = write ? 4'hF : 4'h0;
      @(posedge clk);
      #(DRIVE_DELAY);
      penable = 1;
      start   = cycle;

      // Wait for ready in the middle of a cycle
      @(negedge clk);
      while (pready !== 1'b1) @(negedge clk);
      read_data = prdata;
      slverr = pslverr;

      // Check the completion cycle
      if (address >= ADDR_FLOW) limit = (start < INIT_CYCLES) ? INIT_CYCLES + 3 : start + 4;
      else limit = start;
      if (cycle > limit)
        fail($sformatf(
             "APB access to 0x%05h started in cycle %0d and completed in cycle %0d",
             address,
             start,
             cycle
             ));

      @(posedge clk);
      #(DRIVE_DELAY);
      psel = 0;
      penable = 0;
    end
  endtask

  task apb_write(input [17:0] address, input [31:0] data);
    reg [31:0] unused;
    reg slverr;
    begin
      apb_access(1, address, data, unused, slverr);
      if (slverr !== 1'b0)
        fail($sformatf("write of 0x%08h to 0x%05h returned PSLVERR %b", data, address, slverr));
    end
  endtask

  task apb_check(input [17:0] address, input [31:0] expected);
    reg [31:0] data;
    reg slverr;
    begin
      apb_access(0, address, 32'h0, data, slverr);
      if (slverr !== 1'b0 || data !== expected)
        fail($sformatf(
             "read of 0x%05h: expected 0x%08h, seen 0x%08h PSLVERR %b",
             address,
             expected,
             data,
             slverr
             ));
    end
  endtask

  // Send one descriptor and wait for its transfer
  task send(input [13:0] flow, input [13:0] length, input [19:0] handle);
    begin
      @(posedge clk);
      #(DRIVE_DELAY);
      enq_valid  = 1;
      enq_flow   = flow;
      enq_length = length;
      enq_handle = handle;
      @(negedge clk);
      while (enq_ready !== 1'b1) @(negedge clk);
      @(posedge clk);
      #(DRIVE_DELAY);
      enq_valid = 0;
    end
  endtask

  task expect_tx(input [19:0] handle, input [13:0] length, input [13:0] flow, input [2:0] class_id);
    begin
      expected_tx_handle[tx_expected] = handle;
      expected_tx_length[tx_expected] = length;
      expected_tx_flow[tx_expected] = flow;
      expected_tx_class[tx_expected] = class_id;
      tx_expected = tx_expected + 1;
    end
  endtask

  task expect_disc(input [19:0] handle, input [13:0] length, input [13:0] flow,
                   input [2:0] class_id, input [2:0] reason);
    begin
      expected_disc_handle[disc_expected] = handle;
      expected_disc_length[disc_expected] = length;
      expected_disc_flow[disc_expected] = flow;
      expected_disc_class[disc_expected] = class_id;
      expected_disc_reason[disc_expected] = reason;
      disc_expected = disc_expected + 1;
    end
  endtask

  task wait_cycles(input integer count);
    repeat (count) @(posedge clk);
  endtask

  task flow_entry(input integer flow, input integer class_id, input integer weight);
    apb_write(ADDR_FLOW + 4 * flow, {1'b1, 3'b000, class_id[2:0], weight[24:0]});
  endtask

  // Wait until every expected transfer has been seen
  task drain;
    begin
      while (tx_seen < tx_expected || disc_seen < disc_expected) @(posedge clk);
    end
  endtask

  integer index;

  initial begin
    note($sformatf(
         "sqm_top netlist, %0d flows, %0d cells, %0d delay classes, %0d buckets per zone",
         NUM_FLOWS,
         NUM_CELLS,
         NUM_DELAY_CLASSES,
         BUCKETS_PER_ZONE
         ));

    // Hold reset from time 0 and check the control outputs from the first edge on
    @(posedge clk);
    #(DRIVE_DELAY);
    check_known = 1;
    note("first reset edge passed, control outputs must be known from here on");
    wait_cycles(RESET_CYCLES - 1);
    #(DRIVE_DELAY);
    rst_n = 1;
    in_reset = 0;
    note("reset released");

    // Read the identity during the sweep
    apb_check(ADDR_ID, 32'h5351_4D01);
    apb_check(ADDR_STATUS, 32'h0000_0000);
    note("ID and STATUS read during the sweep");
    wait (cycle == INIT_CYCLES + 4);
    apb_check(ADDR_STATUS, 32'h0000_0001);
    apb_check(ADDR_PARAMS, {
              3'b000,
              5'($clog2(BUCKETS_PER_ZONE)),
              5'b00000,
              3'(NUM_DELAY_CLASSES),
              3'b000,
              5'($clog2(NUM_CELLS)),
              3'b000,
              5'($clog2(NUM_FLOWS))
              });
    note("sweep done, INIT_DONE and PARAMS read");

    // Configure buckets of 64 virtual bytes in class 0 before its flows are enabled
    apb_write(ADDR_BUCKET_SHIFT + 8 * 0, 14);
    apb_write(ADDR_DELAY_BOUND + 8 * 2, BOUND_C);
    flow_entry(FLOW_FILL, 1, 256);
    flow_entry(FLOW_A, 0, WEIGHT_A);
    flow_entry(FLOW_B, 0, WEIGHT_B);
    flow_entry(FLOW_C, 2, 256);
    apb_check(ADDR_FLOW + 4 * FLOW_B, {1'b1, 3'b000, 3'd0, 25'(WEIGHT_B)});
    apb_write(ADDR_CTRL, 1);
    note("four flows configured and enabled");

    // Fill every transmit credit behind a held MAC
    for (index = 0; index < 8; index = index + 1) begin
      expect_tx(20'h00100 + index, 64, FLOW_FILL, 1);
      send(FLOW_FILL, 64, 20'h00100 + index);
    end
    wait_cycles(60);
    if (tx_valid !== 1'b1) fail("no transmit entry is offered behind the held MAC");
    note("8 descriptors of flow 5 hold every transmit credit");

    // Buffer flows A, B and C while no credit is free
    // Class 0 has buckets of 16384 units. A's finish times fall in buckets
    // 2, 4, 6, 8, 10 and 12, lower half. B's fall in bucket 4 upper half, then
    // buckets 9 and 14, lower half. C waits 100000 cycles in class 2, so EDD
    // serves it after class 0.
    send(FLOW_C, 1500, 20'h00400);
    send(FLOW_C, 1500, 20'h00401);
    send(FLOW_A, 128, 20'h00200);
    send(FLOW_B, 128, 20'h00300);
    send(FLOW_A, 128, 20'h00201);
    send(FLOW_B, 128, 20'h00301);
    send(FLOW_A, 128, 20'h00202);
    send(FLOW_B, 128, 20'h00302);
    send(FLOW_A, 128, 20'h00203);
    send(FLOW_A, 128, 20'h00204);
    send(FLOW_A, 128, 20'h00205);
    expect_tx(20'h00200, 128, FLOW_A, 0);
    expect_tx(20'h00201, 128, FLOW_A, 0);
    expect_tx(20'h00300, 128, FLOW_B, 0);
    expect_tx(20'h00202, 128, FLOW_A, 0);
    expect_tx(20'h00203, 128, FLOW_A, 0);
    expect_tx(20'h00301, 128, FLOW_B, 0);
    expect_tx(20'h00204, 128, FLOW_A, 0);
    expect_tx(20'h00205, 128, FLOW_A, 0);
    expect_tx(20'h00302, 128, FLOW_B, 0);
    expect_tx(20'h00400, 1500, FLOW_C, 2);
    expect_tx(20'h00401, 1500, FLOW_C, 2);
    wait_cycles(40);
    apb_check(ADDR_OCCUPANCY, 2 * 6 + 9 * 1);
    note("11 descriptors buffered behind the held MAC, releasing it");

    // Release the MAC and collect the transmit order
    @(posedge clk);
    #(DRIVE_DELAY);
    tx_ready = 1;
    drain();
    note("all 19 transmits seen in the expected order");

    // Send one descriptor of an unknown flow and one of a bad length
    expect_disc(20'h00500, 64, FLOW_UNKNOWN, 0, 2);
    expect_disc(20'h00501, 40, FLOW_A, 0, 4);
    send(FLOW_UNKNOWN, 64, 20'h00500);
    send(FLOW_A, 40, 20'h00501);
    drain();
    note("both invalid descriptors discarded with their reasons");

    // Check the counters after the traffic has settled
    wait_cycles(20);
    apb_check(ADDR_OCCUPANCY, 0);
    apb_check(ADDR_ADMITTED + 32 * 0, 9);
    apb_check(ADDR_ADMITTED + 32 * 1, 8);
    apb_check(ADDR_ADMITTED + 32 * 2, 2);
    apb_check(ADDR_TRANSMITTED + 32 * 0, 9);
    apb_check(ADDR_TRANSMITTED + 32 * 1, 8);
    apb_check(ADDR_TRANSMITTED + 32 * 2, 2);
    apb_check(ADDR_DISCARD_UNKNOWN, 1);
    apb_check(ADDR_DISCARD_LENGTH + 32 * 0, 1);
    apb_check(ADDR_STATUS, 32'h0000_0001);
    note("counters and status read back");

    wait_cycles(10);
    $display("PASS gate cycles=%0d transmits=%0d discards=%0d", cycle, tx_seen, disc_seen);
    $finish;
  end

endmodule

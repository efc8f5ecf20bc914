// Slushy-QM top-level testbench

// Testbench processes update their own state with blocking assignments and
// hand port values to int-based tasks, so these warnings are waived here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// State starts at a known value, BFM outputs are driven by the clocked process
// and by the directed tasks, and task results are used only in part.
/* verilator lint_off PROCASSINIT */
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
// Each test task is compiled as a function of its own, because inlined into
// the selection process the tests made one C++ function that took GCC about
// 15 minutes per build. The tests drive testbench variables only, which the
// scheduler samples at clock edges, so Verilator's IMPURE warning is waived.
/* verilator lint_off IMPURE */

module tb_top
  import sqm_tb_pkg::*;
  import sqm_model_pkg::*;
#(
    parameter int unsigned NUM_FLOWS = 16384,
    parameter int unsigned NUM_CELLS = 16384,
    parameter int unsigned NUM_DELAY_CLASSES = 4,
    parameter int unsigned BUCKETS_PER_ZONE = 4096
);

  localparam int unsigned NUM_CLASSES = 2 * NUM_DELAY_CLASSES;
  localparam int unsigned INIT_CYCLES = (NUM_FLOWS > NUM_CELLS) ? NUM_FLOWS : NUM_CELLS;
  localparam int unsigned HALF_PERIOD = 1302;

  // Register addresses
  localparam logic [17:0] ADDR_ID = 18'h0_0000;
  localparam logic [17:0] ADDR_CTRL = 18'h0_0004;
  localparam logic [17:0] ADDR_STATUS = 18'h0_0008;
  localparam logic [17:0] ADDR_PARAMS = 18'h0_000C;
  localparam logic [17:0] ADDR_THRESHOLD = 18'h0_0010;
  localparam logic [17:0] ADDR_TARGET_RATIO = 18'h0_0014;
  localparam logic [17:0] ADDR_CYCLE = 18'h0_0018;
  localparam logic [17:0] ADDR_OCCUPANCY = 18'h0_001C;
  localparam logic [17:0] ADDR_HIGH_CELLS = 18'h0_0020;
  localparam logic [17:0] ADDR_DISCARD_COUNT = 18'h0_0024;
  localparam logic [17:0] ADDR_LOSS_WEIGHT = 18'h0_0028;
  localparam logic [17:0] ADDR_METER = 18'h0_0040;
  localparam logic [17:0] ADDR_DEFICIT = 18'h0_0060;
  localparam logic [17:0] ADDR_DELAY_BOUND = 18'h0_0080;
  localparam logic [17:0] ADDR_BUCKET_SHIFT = 18'h0_0084;
  localparam logic [17:0] ADDR_COUNTERS = 18'h0_0100;
  localparam logic [17:0] ADDR_DISCARD_UNKNOWN = 18'h0_0300;
  localparam logic [17:0] ADDR_FLOW = 18'h1_0000;

  logic clk = 0;
  logic rst_n = 0;

  logic enq_valid;
  logic enq_ready;
  logic [13:0] enq_flow;
  logic [13:0] enq_length;
  logic [19:0] enq_handle;
  logic tx_valid;
  logic tx_ready;
  logic [19:0] tx_handle;
  logic [13:0] tx_length;
  logic [13:0] tx_flow;
  logic [2:0] tx_class;
  logic disc_valid;
  logic disc_ready;
  logic [19:0] disc_handle;
  logic [13:0] disc_length;
  logic [13:0] disc_flow;
  logic [2:0] disc_class;
  logic [2:0] disc_reason;
  logic psel;
  logic penable;
  logic pwrite;
  logic [17:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  always #(HALF_PERIOD) clk = !clk;

  sqm_top #(
      .NUM_FLOWS(NUM_FLOWS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_DELAY_CLASSES(NUM_DELAY_CLASSES),
      .BUCKETS_PER_ZONE(BUCKETS_PER_ZONE)
  ) u_dut (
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
      .i_pprot(pprot),
      .o_prdata(prdata),
      .o_pready(pready),
      .o_pslverr(pslverr)
  );

  sqm_fabric_bfm #(
      .NUM_FLOWS(NUM_FLOWS)
  ) u_fabric (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_enq_valid(enq_valid),
      .i_enq_ready(enq_ready),
      .o_enq_flow(enq_flow),
      .o_enq_length(enq_length),
      .o_enq_handle(enq_handle)
  );

  sqm_mac_bfm u_mac (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_tx_valid(tx_valid),
      .i_tx_length(tx_length),
      .o_tx_ready(tx_ready)
  );

  sqm_bufmgr_bfm u_bufmgr (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_disc_valid(disc_valid),
      .o_disc_ready(disc_ready)
  );

  sqm_apb_bfm u_apb (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_psel(psel),
      .o_penable(penable),
      .o_pwrite(pwrite),
      .o_paddr(paddr),
      .o_pwdata(pwdata),
      .o_pstrb(pstrb),
      .o_pprot(pprot),
      .i_prdata(prdata),
      .i_pready(pready),
      .i_pslverr(pslverr)
  );

  sqm_scoreboard #(
      .NUM_FLOWS(NUM_FLOWS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_DELAY_CLASSES(NUM_DELAY_CLASSES),
      .BUCKETS_PER_ZONE(BUCKETS_PER_ZONE)
  ) u_scoreboard (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_enq_valid(enq_valid),
      .i_enq_ready(enq_ready),
      .i_enq_flow(enq_flow),
      .i_enq_length(enq_length),
      .i_enq_handle(enq_handle),
      .i_tx_valid(tx_valid),
      .i_tx_ready(tx_ready),
      .i_tx_handle(tx_handle),
      .i_tx_length(tx_length),
      .i_tx_flow(tx_flow),
      .i_tx_class(tx_class),
      .i_disc_valid(disc_valid),
      .i_disc_ready(disc_ready),
      .i_disc_handle(disc_handle),
      .i_disc_length(disc_length),
      .i_disc_flow(disc_flow),
      .i_disc_class(disc_class),
      .i_disc_reason(disc_reason),
      .i_psel(psel),
      .i_penable(penable),
      .i_pwrite(pwrite),
      .i_paddr(paddr),
      .i_pwdata(pwdata),
      .i_pstrb(pstrb),
      .i_prdata(prdata),
      .i_pready(pready),
      .i_pslverr(pslverr)
  );

  `include "sqm_tests.svh"
  `include "sqm_tests_mutants.svh"
  `include "sqm_tests_flowtable.svh"
  `include "sqm_tests_weight.svh"
  `include "sqm_tests_loss.svh"
  `include "sqm_tests_sched.svh"
  `include "sqm_tests_calendar.svh"
  `include "sqm_tests_zone.svh"
  `include "sqm_tests_header.svh"
  `include "sqm_tests_reset.svh"
  `include "sqm_tests_order.svh"
  `include "sqm_tests_stamp.svh"
  `include "sqm_tests_access.svh"

endmodule

// APB master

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

module sqm_apb_bfm (
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic        o_psel,
    output logic        o_penable,
    output logic        o_pwrite,
    output logic [17:0] o_paddr,
    output logic [31:0] o_pwdata,
    output logic [ 3:0] o_pstrb,
    output logic [ 2:0] o_pprot,
    input  logic [31:0] i_prdata,
    input  logic        i_pready,
    input  logic        i_pslverr
);

  bit            busy = 0;
  bit            verbose = 0;

  // Keep a setup phase placed in the last reset cycle, so that its access
  // phase is the first cycle after reset
  bit            hold_in_reset = 0;

  // Cycles since the end of the last reset, and the first access-phase cycle
  // and completion cycle of every access
  longint        cycle = 0;
  longint        phase_start = -1;
  longint        last_start = -1;
  longint        last_end = -1;
  longint        access_starts     [$];
  longint        access_ends       [$];

  // Pin values that the tasks request
  // The tasks set these with blocking assignments and one process drives the
  // pins from them. An access task is inlined at every call site, and a pin
  // assigned inside it would carry one delayed-assignment flag per call site,
  // which every clock edge then scans.
  logic          next_psel = 0;
  logic          next_penable = 0;
  logic          next_pwrite = 0;
  logic   [17:0] next_paddr = 0;
  logic   [31:0] next_pwdata = 0;
  logic   [ 3:0] next_pstrb = 0;
  logic   [ 2:0] next_pprot = 0;
  event          drive;

  // Drive the requested pin values
  always @(drive) begin
    o_psel <= next_psel;
    o_penable <= next_penable;
    o_pwrite <= next_pwrite;
    o_paddr <= next_paddr;
    o_pwdata <= next_pwdata;
    o_pstrb <= next_pstrb;
    o_pprot <= next_pprot;
  end

  initial verbose = $test$plusargs("verbose");

  initial begin
    o_psel = 0;
    o_penable = 0;
    o_pwrite = 0;
    o_paddr = 0;
    o_pwdata = 0;
    o_pstrb = 0;
    o_pprot = 0;
  end

  // Drive the setup phase, then the access phase until ready or a reset
  task automatic transfer(input bit write, input logic [17:0] address, input logic [31:0] data,
                          input logic [3:0] strobe, output bit aborted);
    aborted = 0;
    next_psel = 1;
    next_penable = 0;
    next_pwrite = write;
    next_paddr = address;
    next_pwdata = write ? data : 32'($urandom);
    next_pstrb = write ? strobe : 4'($urandom);
    next_pprot = 3'($urandom);
    ->drive;
    @(posedge i_clk);

    next_penable = 1;
    ->drive;
    forever begin
      @(posedge i_clk);
      if (!i_rst_n) begin
        aborted = 1;
        break;
      end
      if (i_pready) break;
    end
  endtask

  // Release the bus and idle one cycle, so that the next setup phase is not
  // merged with this release
  task automatic release_bus(input bit aborted);
    next_psel = 0;
    next_penable = 0;
    ->drive;
    if (!aborted) @(posedge i_clk);
    busy = 0;
  endtask

  // Run one access; aborted is set when a reset ends it
  task automatic access (input bit write, input logic [17:0] address, input logic [31:0] data,
                         input logic [3:0] strobe, output logic [31:0] read_data, output bit slverr,
                         output bit aborted);
    while (busy) @(posedge i_clk);
    busy = 1;
    aborted = 0;
    read_data = 0;
    slverr = 0;

    transfer(write, address, data, strobe, aborted);
    read_data = i_prdata;
    slverr = i_pslverr;
    if (verbose) begin
      string kind;
      kind = write ? "write" : "read";
      if (aborted) kind = {kind, " aborted by reset"};
      $display("[%0t] APB %s 0x%05h data 0x%08h PSLVERR %0b", $time, kind, address,
               write ? data : read_data, slverr);
    end
    release_bus(aborted);
  endtask

  // Run writes back to back, each setup phase in the cycle after the last
  // completion, as APB4 allows without an idle cycle
  task automatic write_burst(input logic [17:0] addresses[$], input logic [31:0] words[$],
                             output bit refused[$], output bit aborted);
    while (busy) @(posedge i_clk);
    busy = 1;
    aborted = 0;
    refused.delete();
    foreach (addresses[i]) begin
      transfer(1, addresses[i], words[i], 4'hF, aborted);
      if (aborted) break;
      refused.push_back(i_pslverr);
      if (verbose)
        $display(
            "[%0t] APB write 0x%05h data 0x%08h PSLVERR %0b (burst)",
            $time,
            addresses[i],
            words[i],
            i_pslverr
        );
    end
    release_bus(aborted);
  endtask

  task automatic write(input logic [17:0] address, input logic [31:0] data, output bit slverr);
    logic [31:0] unused_data;
    bit aborted;
    access (1, address, data, 4'hF, unused_data, slverr, aborted);
  endtask

  task automatic write_strobe(input logic [17:0] address, input logic [31:0] data,
                              input logic [3:0] strobe, output bit slverr);
    logic [31:0] unused_data;
    bit aborted;
    access (1, address, data, strobe, unused_data, slverr, aborted);
  endtask

  task automatic read(input logic [17:0] address, output logic [31:0] data, output bit slverr);
    bit aborted;
    access (0, address, 32'h0, 4'h0, data, slverr, aborted);
  endtask

  // Record the cycles of each access as it completes
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle = 0;
      phase_start = -1;
    end else begin
      if (o_psel && o_penable && phase_start < 0) phase_start = cycle;
      if (o_psel && o_penable && i_pready) begin
        last_start = phase_start;
        last_end   = cycle;
        access_starts.push_back(phase_start);
        access_ends.push_back(cycle);
        if (access_ends.size() > 64) begin
          void'(access_starts.pop_front());
          void'(access_ends.pop_front());
        end
        phase_start = -1;
      end
      cycle++;
    end
  end

  // Drop an access cut by reset
  always @(posedge i_clk) begin
    if (!i_rst_n && !hold_in_reset) begin
      next_psel = 0;
      next_penable = 0;
      ->drive;
    end
  end

endmodule

// Single-port RAM

`ifdef SQM_RAM_BLACKBOX
// The black box has ports only, so its pins are neither used nor driven.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
`endif

module sqm_ram_1rw #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic [ WIDTH-1:0] o_rd_data
);

`ifndef SQM_RAM_BLACKBOX

  logic [WIDTH-1:0] mem_r[DEPTH];

  // Write or read, holding read data across writes
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_wr_en) begin
        mem_r[i_addr] <= i_wr_data;
      end else begin
        o_rd_data <= mem_r[i_addr];
      end
    end
  end

`endif

`ifndef SYNTHESIS
`ifndef SQM_RAM_BLACKBOX

  // Check address range
  property p_addr_in_range;
    @(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH);
  endproperty
  a_addr_in_range :
  assert property (p_addr_in_range);

`endif
`endif

endmodule

`ifdef SQM_RAM_BLACKBOX
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
`endif

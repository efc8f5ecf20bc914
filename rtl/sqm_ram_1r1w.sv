// One-read one-write RAM

`ifdef SQM_RAM_BLACKBOX
// The black box has ports only, so its pins are neither used nor driven.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
`endif

module sqm_ram_1r1w #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data
);

`ifndef SQM_RAM_BLACKBOX

  logic [WIDTH-1:0] mem_r[DEPTH];

  // Write the array
  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= i_wr_data;
    end
  end

  // Read, old data on a collision
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      o_rd_data <= mem_r[i_rd_addr];
    end
  end

`endif

`ifndef SYNTHESIS
`ifndef SQM_RAM_BLACKBOX

  // Check address range
  property p_rd_addr_in_range;
    @(posedge i_clk) i_rd_en |-> (32'(i_rd_addr) < DEPTH);
  endproperty
  a_rd_addr_in_range :
  assert property (p_rd_addr_in_range);

  property p_wr_addr_in_range;
    @(posedge i_clk) i_wr_en |-> (32'(i_wr_addr) < DEPTH);
  endproperty
  a_wr_addr_in_range :
  assert property (p_wr_addr_in_range);

`endif
`endif

endmodule

`ifdef SQM_RAM_BLACKBOX
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
`endif

// Table RAM with same-cycle write forwarding

module sqm_queue_mem_table #(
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

  logic [WIDTH-1:0] ram_data;
  logic             forward_r;
  logic [WIDTH-1:0] forward_data_r;

  sqm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(ram_data),
      .i_wr_en  (i_wr_en),
      .i_wr_addr(i_wr_addr),
      .i_wr_data(i_wr_data)
  );

  // Return the write of the read cycle, because the RAM returns old data
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      forward_r      <= i_wr_en && (i_wr_addr == i_rd_addr);
      forward_data_r <= i_wr_data;
    end
  end

  assign o_rd_data = forward_r ? forward_data_r : ram_data;

endmodule

// RAM model for gate-level runs

module sqm_gate_ram #(
    parameter integer ADDR_W = 10,
    parameter integer WIDTH  = 32
) (
    input  wire              i_clk,
    input  wire              i_rd_en,
    input  wire [ADDR_W-1:0] i_rd_addr,
    output reg  [ WIDTH-1:0] o_rd_data,
    input  wire              i_wr_en,
    input  wire [ADDR_W-1:0] i_wr_addr,
    input  wire [ WIDTH-1:0] i_wr_data
);

  reg [WIDTH-1:0] memory[0:(1 << ADDR_W) - 1];
  integer word;

  // Read before write, so that a read of the word being written returns the old data
  always @(posedge i_clk) begin
    if (i_rd_en === 1'b1) o_rd_data <= memory[i_rd_addr];
    else if (i_rd_en !== 1'b0) o_rd_data <= {WIDTH{1'bx}};
  end

  // Spoil what an unknown write enable or address could have written
  always @(posedge i_clk) begin
    if (i_wr_en !== 1'b0) begin
      if (^i_wr_addr === 1'bx)
        for (word = 0; word < (1 << ADDR_W); word = word + 1) memory[word] <= {WIDTH{1'bx}};
      else if (i_wr_en === 1'b1) memory[i_wr_addr] <= i_wr_data;
      else memory[i_wr_addr] <= {WIDTH{1'bx}};
    end
  end

endmodule

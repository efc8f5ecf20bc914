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
`ifdef SQM_RAM_MACROS

  // Layout builds put an array above 4,096 bits into banks of 128 x 64
  // register-file tiles, because the flow refuses larger flip-flop arrays.
  localparam int unsigned MAX_FLOP_BITS = 4096;
  localparam bit USE_TILES = DEPTH * WIDTH > MAX_FLOP_BITS;

`else

  localparam bit USE_TILES = 1'b0;

`endif

  if (USE_TILES) begin : g_tiles

`ifdef SQM_RAM_MACROS

    localparam int unsigned TILE_DEPTH = 128;
    localparam int unsigned TILE_WIDTH = 64;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned WIDE_ADDR_W = TILE_ADDR_W + ROW_W;
    localparam int unsigned PADDED_W = COLUMNS * TILE_WIDTH;

    logic [WIDE_ADDR_W-1:0] rd_addr_wide;
    logic [WIDE_ADDR_W-1:0] wr_addr_wide;
    logic [      ROW_W-1:0] rd_row;
    logic [      ROW_W-1:0] wr_row;
    logic [      ROW_W-1:0] rd_row_r;
    logic [   PADDED_W-1:0] wr_data_padded;
    logic [   PADDED_W-1:0] row_data       [ROWS];

    // Split the addresses into tile row and tile word
    always_comb begin
      rd_addr_wide = '0;
      wr_addr_wide = '0;
      rd_addr_wide[ADDR_W-1:0] = i_rd_addr;
      wr_addr_wide[ADDR_W-1:0] = i_wr_addr;
    end

    assign rd_row = rd_addr_wide[WIDE_ADDR_W-1:TILE_ADDR_W];
    assign wr_row = wr_addr_wide[WIDE_ADDR_W-1:TILE_ADDR_W];
    assign wr_data_padded = PADDED_W'(i_wr_data);

    // Tile array
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic [PADDED_W-1:0] data;

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_128x64 u_tile (
            .rclk     (i_clk),
            .ren_in   (i_rd_en && (rd_row == ROW_W'(row))),
            .raddr_in (rd_addr_wide[TILE_ADDR_W-1:0]),
            .rdata_out(data[column*TILE_WIDTH+:TILE_WIDTH]),
            .wclk     (i_clk),
            .wen_in   (i_wr_en && (wr_row == ROW_W'(row))),
            .waddr_in (wr_addr_wide[TILE_ADDR_W-1:0]),
            .wdata_in (wr_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}})
        );
      end

      assign row_data[row] = data;
    end

    // Select the row that was read, holding it while no read is made
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_row_r <= rd_row;
      end
    end

    assign o_rd_data = row_data[rd_row_r][WIDTH-1:0];

`endif

  end else begin : g_flops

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

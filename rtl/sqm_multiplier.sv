// Length by inverse-weight multiplier

module sqm_multiplier
  import sqm_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_valid,
    input  length_t  i_length,
    input  weight_t  i_weight,
    output logic     o_valid,
    output product_t o_product
);

  localparam int unsigned LOW_W = (WEIGHT_W + 1) / 2;
  localparam int unsigned HIGH_W = WEIGHT_W - LOW_W;
  localparam int unsigned PART_LOW_W = LEN_W + LOW_W;
  localparam int unsigned PART_HIGH_W = LEN_W + HIGH_W;

  logic                   stage1_valid_r;
  logic [ PART_LOW_W-1:0] part_low_r;
  logic [PART_HIGH_W-1:0] part_high_r;

  // Multiply by each weight half
  // The valid pipe has no reset. It clears two cycles after i_valid falls, so
  // a reset that holds i_valid low for two cycles leaves it known.
  always_ff @(posedge i_clk) begin
    stage1_valid_r <= i_valid;
    if (i_valid) begin
      part_low_r  <= PART_LOW_W'(i_length) * PART_LOW_W'(i_weight[LOW_W-1:0]);
      part_high_r <= PART_HIGH_W'(i_length) * PART_HIGH_W'(i_weight[WEIGHT_W-1:LOW_W]);
    end
  end

  // Sum the partial products
  always_ff @(posedge i_clk) begin
    o_valid <= stage1_valid_r;
    if (stage1_valid_r) begin
      o_product <= PRODUCT_W'(part_low_r) + (PRODUCT_W'(part_high_r) << LOW_W);
    end
  end

endmodule

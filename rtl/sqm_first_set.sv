// Lowest set bit search

module sqm_first_set #(
    parameter  int unsigned WIDTH   = 16,
    localparam int unsigned INDEX_W = $clog2(WIDTH)
) (
    input  logic [  WIDTH-1:0] i_word,
    output logic [INDEX_W-1:0] o_index
);

  logic [WIDTH-1:0] part;

  // Halve the word from the top level down
  // An empty word gives the last index, so every caller qualifies the index
  // with its own hit flag.
  always_comb begin
    part = i_word;
    for (int level = INDEX_W - 1; level >= 0; level--) begin
      o_index[level] = (part & ~({WIDTH{1'b1}} << (1 << level))) == '0;
      if (o_index[level]) begin
        part = part >> (1 << level);
      end
    end
  end

`ifndef SYNTHESIS

  // Check the parameters
  if ((WIDTH < 2) || (WIDTH != 2 ** INDEX_W)) begin : g_bad_width
    $error("WIDTH must be a power of two from 2");
  end

`endif

endmodule

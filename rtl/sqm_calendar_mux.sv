// Calendar read mux tree

module sqm_calendar_mux #(
    parameter int unsigned WIDTH      = 16,
    parameter int unsigned NUM_INPUTS = 2,
    parameter int unsigned SELECT_W   = 1
) (
    input  logic [NUM_INPUTS-1:0][WIDTH-1:0] i_data,
    input  logic [  SELECT_W-1:0]            i_select,
    output logic [     WIDTH-1:0]            o_data
);

  localparam int unsigned NUM_LEAVES = 2 ** SELECT_W;

  // One node vector per level, the leaves at level SELECT_W
  for (genvar level = 0; level <= SELECT_W; level++) begin : g_level
    logic [WIDTH-1:0] node[2**level];
  end

  // Pad the inputs to a power of two
  for (genvar leaf = 0; leaf < NUM_LEAVES; leaf++) begin : g_leaf
    if (leaf < NUM_INPUTS) begin : g_input
      assign g_level[SELECT_W].node[leaf] = i_data[leaf];
    end else begin : g_pad
      assign g_level[SELECT_W].node[leaf] = '0;
    end
  end

  // Select with the low bit next to the leaves
  for (genvar level = 0; level < SELECT_W; level++) begin : g_select
    for (genvar index = 0; index < 2 ** level; index++) begin : g_node
      assign g_level[level].node[index] = i_select[SELECT_W-1-level] ?
          g_level[level+1].node[2*index+1] : g_level[level+1].node[2*index];
    end
  end

  assign o_data = g_level[0].node[0];

`ifndef SYNTHESIS

  // Check the parameters
  if ((SELECT_W < 1) || (NUM_INPUTS < 1) || (NUM_INPUTS > NUM_LEAVES)) begin : g_bad_inputs
    $error("NUM_INPUTS must be from 1 to 2 ** SELECT_W");
  end

`endif

endmodule

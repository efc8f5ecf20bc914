// Calendar bitmap of one class and zone

module sqm_calendar_plane #(
    parameter  int unsigned NUM_GROUPS       = 256,
    parameter  int unsigned GROUPS_PER_BLOCK = 16,
    parameter  int unsigned NUM_SET_PORTS    = 2,
    localparam int unsigned WAYS             = 16,
    localparam int unsigned LEAF_BITS        = 2 * WAYS,
    localparam int unsigned NUM_BLOCKS       = NUM_GROUPS / GROUPS_PER_BLOCK
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_set_hit  [NUM_SET_PORTS],
    input logic [NUM_GROUPS-1:0] i_set_group[NUM_SET_PORTS],
    input logic [ LEAF_BITS-1:0] i_set_bit  [NUM_SET_PORTS],

    input logic                  i_clear_hit,
    input logic [NUM_GROUPS-1:0] i_clear_group,
    input logic [ LEAF_BITS-1:0] i_clear_bit,

    output logic [NUM_GROUPS-1:0][       LEAF_BITS-1:0] o_leaf_words,
    output logic [NUM_BLOCKS-1:0][GROUPS_PER_BLOCK-1:0] o_group_words,
    output logic [NUM_BLOCKS-1:0]                       o_block_word
);

  typedef logic [LEAF_BITS-1:0] leaf_word_t;

  // Decode the words that the ports write
  logic [NUM_GROUPS-1:0] leaf_set;
  logic [NUM_GROUPS-1:0] leaf_clear;
  logic [NUM_GROUPS-1:0] leaf_write;
  logic [NUM_BLOCKS-1:0] block_write;

  always_comb begin
    leaf_set = '0;
    for (int port = 0; port < NUM_SET_PORTS; port++) begin
      leaf_set |= i_set_hit[port] ? i_set_group[port] : '0;
    end
  end

  assign leaf_clear = i_clear_hit ? i_clear_group : '0;
  assign leaf_write = leaf_set | leaf_clear;

  always_comb begin
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      block_write[block] = |leaf_write[block*GROUPS_PER_BLOCK+:GROUPS_PER_BLOCK];
    end
  end

  logic [NUM_GROUPS-1:0][LEAF_BITS-1:0] leaf_r;
  logic [NUM_GROUPS-1:0]                group_r;
  logic [NUM_BLOCKS-1:0]                block_r;

  // Form a word's next value from its own bits and enables
  // The sets arrive a cycle after they were issued, so a clear of the same bit
  // was issued after them and wins.
  function automatic leaf_word_t leaf_next(input int group);
    leaf_word_t result;
    result = leaf_r[group];
    for (int port = 0; port < NUM_SET_PORTS; port++) begin
      if (i_set_hit[port] && i_set_group[port][group]) begin
        result |= i_set_bit[port];
      end
    end
    if (leaf_clear[group]) begin
      result &= ~i_clear_bit;
    end
    return result;
  endfunction

  // Form a block bit from the next values of its own groups
  function automatic logic block_next(input int block);
    logic result;
    result = 1'b0;
    for (int way = 0; way < GROUPS_PER_BLOCK; way++) begin
      if (leaf_write[block*GROUPS_PER_BLOCK+way]) begin
        result |= |leaf_next(block * GROUPS_PER_BLOCK + way);
      end else begin
        result |= group_r[block*GROUPS_PER_BLOCK+way];
      end
    end
    return result;
  endfunction

  // Load the words and summaries that the ports write
  // The loops evaluate only written words, which keeps simulation cheap.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leaf_r  <= '0;
      group_r <= '0;
      block_r <= '0;
    end else begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (leaf_write[group]) begin
          leaf_r[group]  <= leaf_next(group);
          group_r[group] <= |leaf_next(group);
        end
      end
      for (int block = 0; block < NUM_BLOCKS; block++) begin
        if (block_write[block]) begin
          block_r[block] <= block_next(block);
        end
      end
    end
  end

  assign o_leaf_words  = leaf_r;
  assign o_group_words = group_r;
  assign o_block_word  = block_r;

`ifndef SYNTHESIS

  // Check the parameters
  if ((NUM_BLOCKS * GROUPS_PER_BLOCK != NUM_GROUPS) || (GROUPS_PER_BLOCK > WAYS) ||
      (NUM_BLOCKS > WAYS)) begin : g_bad_geometry
    $error("NUM_GROUPS must be a multiple of GROUPS_PER_BLOCK, with at most 16 of each");
  end

  // Check the summaries against the words below
  logic [NUM_GROUPS-1:0] leaf_any;
  logic [NUM_BLOCKS-1:0] group_any;

  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      leaf_any[group] = |leaf_r[group];
    end
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      group_any[block] = |group_r[block*GROUPS_PER_BLOCK+:GROUPS_PER_BLOCK];
    end
  end

  a_group_summary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_r == leaf_any);

  a_block_summary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) block_r == group_any);

`endif

endmodule

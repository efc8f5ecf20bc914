// Calendar bitmap of one class and zone

module sqm_calendar_plane #(
    parameter  int unsigned NUM_GROUPS       = 256,
    parameter  int unsigned GROUPS_PER_BLOCK = 16,
    parameter  int unsigned NUM_SET_PORTS    = 2,
    localparam int unsigned WAYS             = 16,
    localparam int unsigned LEAF_BITS        = 2 * WAYS,
    localparam int unsigned NUM_BLOCKS       = NUM_GROUPS / GROUPS_PER_BLOCK,
    localparam int unsigned GROUP_W          = $clog2(NUM_GROUPS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_set_hit  [NUM_SET_PORTS],
    input logic [NUM_GROUPS-1:0] i_set_group[NUM_SET_PORTS],
    input logic [ LEAF_BITS-1:0] i_set_bit  [NUM_SET_PORTS],

    input logic                  i_clear_hit,
    input logic [NUM_GROUPS-1:0] i_clear_group,
    input logic [ LEAF_BITS-1:0] i_clear_bit,
    input logic                  i_clear_keeps,

    output logic [NUM_GROUPS-1:0][       LEAF_BITS-1:0] o_leaf_words,
    output logic [NUM_BLOCKS-1:0][GROUPS_PER_BLOCK-1:0] o_group_words,
    output logic [NUM_BLOCKS-1:0]                       o_block_word
);

  typedef logic [LEAF_BITS-1:0] leaf_word_t;
  typedef logic [GROUP_W-1:0] group_t;

  // Decode the words that the ports write
  logic [NUM_GROUPS-1:0] leaf_set;
  logic [NUM_GROUPS-1:0] leaf_clear;
  logic [NUM_GROUPS-1:0] leaf_write;

  always_comb begin
    leaf_set = '0;
    for (int port = 0; port < NUM_SET_PORTS; port++) begin
      leaf_set |= i_set_hit[port] ? i_set_group[port] : '0;
    end
  end

  assign leaf_clear = i_clear_hit ? i_clear_group : '0;
  assign leaf_write = leaf_set | leaf_clear;

  // Apply the clear and set masks of the ports that hit one word
  function automatic leaf_word_t leaf_next(input group_t group, input leaf_word_t word);
    leaf_word_t result;
    result = leaf_clear[group] ? (word & ~i_clear_bit) : word;
    for (int port = 0; port < NUM_SET_PORTS; port++) begin
      if (i_set_hit[port] && i_set_group[port][group]) begin
        result |= i_set_bit[port];
      end
    end
    return result;
  endfunction

  // Load each leaf word under its own enable. The loop keeps simulation cheap,
  // because a word is evaluated only when it is written.
  logic [NUM_GROUPS-1:0][LEAF_BITS-1:0] leaf_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leaf_r <= '0;
    end else begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (leaf_write[group]) begin
          leaf_r[group] <= leaf_next(group_t'(group), leaf_r[group]);
        end
      end
    end
  end

  assign o_leaf_words = leaf_r;

  // Group summary bits over both halves. A cleared word keeps its bit only when
  // the cleared word has another bit left, and a set to the same word wins.
  logic [NUM_GROUPS-1:0] group_nxt;
  logic [NUM_GROUPS-1:0] group_r;
  logic [NUM_BLOCKS-1:0] group_write;

  assign group_nxt = leaf_set | (leaf_clear & {NUM_GROUPS{i_clear_keeps}}) | (group_r & ~leaf_clear);

  always_comb begin
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      group_write[block] = |leaf_write[block*GROUPS_PER_BLOCK+:GROUPS_PER_BLOCK];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_r <= '0;
    end else begin
      for (int block = 0; block < NUM_BLOCKS; block++) begin
        if (group_write[block]) begin
          group_r[block*GROUPS_PER_BLOCK+:GROUPS_PER_BLOCK] <=
              group_nxt[block*GROUPS_PER_BLOCK+:GROUPS_PER_BLOCK];
        end
      end
    end
  end

  assign o_group_words = group_r;

  // Block summary word
  logic [NUM_BLOCKS-1:0] block_nxt;
  logic [NUM_BLOCKS-1:0] block_r;

  always_comb begin
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      block_nxt[block] = |group_nxt[block*GROUPS_PER_BLOCK+:GROUPS_PER_BLOCK];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_r <= '0;
    end else if (|group_write) begin
      block_r <= block_nxt;
    end
  end

  assign o_block_word = block_r;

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

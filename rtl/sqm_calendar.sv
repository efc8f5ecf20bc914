// Calendar bitmaps and first-set search

module sqm_calendar
  import sqm_pkg::*;
#(
    parameter  int unsigned NUM_CLASSES      = 8,
    parameter  int unsigned BUCKETS_PER_ZONE = 4096,
    parameter  int unsigned SEARCH_TAG_W     = 8,
    localparam int unsigned BUCKET_W         = $clog2(BUCKETS_PER_ZONE),
    localparam int unsigned NUM_SET_PORTS    = 2,
    localparam int unsigned NUM_PROBE_PORTS  = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                     i_set_valid [NUM_SET_PORTS],
    input class_id_t                i_set_class [NUM_SET_PORTS],
    input logic                     i_set_zone  [NUM_SET_PORTS],
    input logic      [BUCKET_W-1:0] i_set_bucket[NUM_SET_PORTS],

    input logic                     i_clear_valid,
    input class_id_t                i_clear_class,
    input logic                     i_clear_zone,
    input logic      [BUCKET_W-1:0] i_clear_bucket,

    input logic                         i_search_valid,
    input class_id_t                    i_search_class,
    input logic                         i_search_cur_zone,
    input logic                         i_search_start_zone,
    input logic      [    BUCKET_W-1:0] i_search_start_bucket,
    input logic      [SEARCH_TAG_W-1:0] i_search_tag,

    output logic                    o_result_valid,
    output logic                    o_result_found,
    output logic                    o_result_zone,
    output logic [    BUCKET_W-1:0] o_result_bucket,
    output logic [SEARCH_TAG_W-1:0] o_result_tag,

    input  class_id_t                i_probe_class [NUM_PROBE_PORTS],
    input  logic                     i_probe_zone  [NUM_PROBE_PORTS],
    input  logic      [BUCKET_W-1:0] i_probe_bucket[NUM_PROBE_PORTS],
    output logic                     o_probe_set   [NUM_PROBE_PORTS],

    output logic [NUM_CLASSES-1:0] o_nonempty
);

  // Summary geometry
  localparam int unsigned NUM_ZONES = 2;
  localparam int unsigned WAYS = 16;
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned GROUP_W = BUCKET_W - WAY_W;
  localparam int unsigned NUM_GROUPS = 2 ** GROUP_W;
  localparam int unsigned GROUP_IN_BLOCK_W = (GROUP_W < WAY_W) ? GROUP_W : WAY_W;
  localparam int unsigned GROUPS_PER_BLOCK = 2 ** GROUP_IN_BLOCK_W;
  localparam int unsigned BLOCK_BITS = GROUP_W - GROUP_IN_BLOCK_W;
  localparam int unsigned NUM_BLOCKS = 2 ** BLOCK_BITS;
  localparam int unsigned BLOCK_W = (BLOCK_BITS > 0) ? BLOCK_BITS : 1;
  localparam int unsigned CLASS_IDX_W = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1;
  localparam int unsigned POS_W = BUCKET_W + 1;

  typedef logic [WAYS-1:0] way_word_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [CLASS_IDX_W-1:0] class_idx_t;
  typedef logic [POS_W-1:0] pos_t;

  typedef struct packed {
    logic valid;
    pos_t pos;
  } pick_t;

  // Bitmap and summaries
  way_word_t                        bucket_bits_r  [NUM_CLASSES][NUM_ZONES] [NUM_GROUPS];
  way_word_t                        bucket_bits_nxt[NUM_CLASSES][NUM_ZONES] [NUM_GROUPS];
  logic      [GROUPS_PER_BLOCK-1:0] group_bits_r   [NUM_CLASSES][NUM_ZONES] [NUM_BLOCKS];
  logic      [GROUPS_PER_BLOCK-1:0] group_bits_nxt [NUM_CLASSES][NUM_ZONES] [NUM_BLOCKS];
  logic      [      NUM_BLOCKS-1:0] block_bits_r   [NUM_CLASSES][NUM_ZONES];
  logic      [      NUM_BLOCKS-1:0] block_bits_nxt [NUM_CLASSES][NUM_ZONES];

  // Find the lowest set bit of a summary word
  function automatic way_t first_set(input way_word_t word);
    first_set = '0;
    for (int i = WAYS - 1; i >= 0; i--) begin
      if (word[i]) begin
        first_set = way_t'(i);
      end
    end
  endfunction

  // Keep the bits at or above a way
  function automatic way_word_t mask_from(input way_t way);
    return way_word_t'({WAYS{1'b1}} << way);
  endfunction

  // Keep the bits above a way
  function automatic way_word_t mask_after(input way_t way);
    return way_word_t'({{(WAYS - 1) {1'b1}}, 1'b0} << way);
  endfunction

  // Split bucket and group numbers into their fields. Each helper takes the
  // whole number and keeps its own field.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic group_t group_of(input logic [BUCKET_W-1:0] bucket);
    return bucket[BUCKET_W-1:WAY_W];
  endfunction

  function automatic way_t offset_of(input logic [BUCKET_W-1:0] bucket);
    return bucket[WAY_W-1:0];
  endfunction

  function automatic block_t block_of(input group_t group);
    return block_t'((GROUP_W + 1)'(group) >> GROUP_IN_BLOCK_W);
  endfunction

  function automatic way_t group_in_block(input group_t group);
    return way_t'(group);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Blocks narrower than 16 groups exist only when there is a single block, so
  // truncating the concatenation drops only unused way bits.
  function automatic group_t group_at(input block_t block, input way_t way);
    return group_t'({block, way});
  endfunction

  // Zone-order position relative to the current zone
  function automatic pos_t position(input logic cur_zone, input logic zone,
                                    input logic [BUCKET_W-1:0] bucket);
    return {zone != cur_zone, bucket};
  endfunction

  // Pick the earlier of two candidates
  function automatic pick_t earlier(input pick_t first, input pick_t second);
    if (!first.valid) begin
      return second;
    end
    if (!second.valid) begin
      return first;
    end
    return (second.pos < first.pos) ? second : first;
  endfunction

  // Apply the clear, then the sets
  class_idx_t clear_class;
  class_idx_t set_class[NUM_SET_PORTS];

  assign clear_class = class_idx_t'(i_clear_class);

  for (genvar i = 0; i < NUM_SET_PORTS; i++) begin : g_set_class
    assign set_class[i] = class_idx_t'(i_set_class[i]);
  end

  always_comb begin
    bucket_bits_nxt = bucket_bits_r;
    if (i_clear_valid) begin
      bucket_bits_nxt[clear_class][i_clear_zone][group_of(i_clear_bucket)][
          offset_of(i_clear_bucket)] = 1'b0;
    end
    for (int i = 0; i < NUM_SET_PORTS; i++) begin
      if (i_set_valid[i]) begin
        bucket_bits_nxt[set_class[i]][i_set_zone[i]][group_of(i_set_bucket[i])][
            offset_of(i_set_bucket[i])] = 1'b1;
      end
    end
  end

  // Rebuild the summaries of every block
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    for (genvar z = 0; z < NUM_ZONES; z++) begin : g_zone
      for (genvar b = 0; b < NUM_BLOCKS; b++) begin : g_block
        logic [GROUPS_PER_BLOCK-1:0] group_word;
        for (genvar g = 0; g < GROUPS_PER_BLOCK; g++) begin : g_group
          assign group_word[g] = |bucket_bits_nxt[c][z][b*GROUPS_PER_BLOCK+g];
        end
        assign group_bits_nxt[c][z][b] = group_word;
        assign block_bits_nxt[c][z][b] = |group_word;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bucket_bits_r <= '{default: '0};
      group_bits_r  <= '{default: '0};
      block_bits_r  <= '{default: '0};
    end else begin
      bucket_bits_r <= bucket_bits_nxt;
      group_bits_r  <= group_bits_nxt;
      block_bits_r  <= block_bits_nxt;
    end
  end

  // Probe and class status
  for (genvar p = 0; p < NUM_PROBE_PORTS; p++) begin : g_probe
    class_idx_t probe_class;
    way_word_t  probe_word;
    assign probe_class = class_idx_t'(i_probe_class[p]);
    assign probe_word = bucket_bits_r[probe_class][i_probe_zone[p]][group_of(i_probe_bucket[p])];
    assign o_probe_set[p] = probe_word[offset_of(i_probe_bucket[p])];
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_nonempty
    assign o_nonempty[c] = |{block_bits_r[c][0], block_bits_r[c][1]};
  end

  // Locate stage
  class_idx_t search_class;
  logic       other_zone;
  group_t     start_group;
  way_t       start_offset;
  block_t     start_block;
  pos_t       start_pos;

  assign search_class = class_idx_t'(i_search_class);
  assign other_zone   = !i_search_start_zone;
  assign start_group  = group_of(i_search_start_bucket);
  assign start_offset = offset_of(i_search_start_bucket);
  assign start_block  = block_of(start_group);
  assign start_pos    = position(i_search_cur_zone, i_search_start_zone, i_search_start_bucket);

  // Select the summaries of the searched class
  way_word_t start_bits;
  way_word_t start_groups;
  way_word_t start_blocks;
  way_word_t other_blocks;

  assign start_bits   = bucket_bits_r[search_class][i_search_start_zone][start_group];
  assign start_groups = way_word_t'(group_bits_r[search_class][i_search_start_zone][start_block]);
  assign start_blocks = way_word_t'(block_bits_r[search_class][i_search_start_zone]);
  assign other_blocks = way_word_t'(block_bits_r[search_class][other_zone]);

  // Mask the start bucket within its group
  way_word_t start_word;
  logic      start_hit;

  assign start_word = start_bits & mask_from(start_offset);
  assign start_hit  = |start_word;

  // Mask the start group within its block
  way_word_t block_word;
  logic      block_hit;
  group_t    block_group;

  assign block_word  = start_groups & mask_after(group_in_block(start_group));
  assign block_hit   = |block_word;
  assign block_group = group_at(start_block, first_set(block_word));

  // Mask the start block within its zone, then descend
  way_word_t zone_word;
  logic      zone_hit;
  block_t    zone_block;
  way_word_t zone_groups;
  group_t    zone_group;

  assign zone_word   = start_blocks & mask_after(way_t'(start_block));
  assign zone_hit    = |zone_word;
  assign zone_block  = block_t'(first_set(zone_word));
  assign zone_groups = way_word_t'(group_bits_r[search_class][i_search_start_zone][zone_block]);
  assign zone_group  = group_at(zone_block, first_set(zone_groups));

  // Search the other zone only from the current one
  logic      wrap_hit;
  block_t    wrap_block;
  way_word_t wrap_groups;
  group_t    wrap_group;

  assign wrap_hit    = (i_search_start_zone == i_search_cur_zone) && (|other_blocks);
  assign wrap_block  = block_t'(first_set(other_blocks));
  assign wrap_groups = way_word_t'(group_bits_r[search_class][other_zone][wrap_block]);
  assign wrap_group  = group_at(wrap_block, first_set(wrap_groups));

  // Take the earliest level that hit
  logic   locate_found;
  logic   locate_zone;
  group_t locate_group;

  always_comb begin
    locate_found = 1'b1;
    locate_zone  = i_search_start_zone;
    locate_group = start_group;
    if (start_hit) begin
      locate_group = start_group;
    end else if (block_hit) begin
      locate_group = block_group;
    end else if (zone_hit) begin
      locate_group = zone_group;
    end else if (wrap_hit) begin
      locate_zone  = other_zone;
      locate_group = wrap_group;
    end else begin
      locate_found = 1'b0;
    end
  end

  // Read the bit under the clear, so that the resolve stage restores only a bit
  // that was set
  way_word_t clear_word;
  logic      clear_was_set;

  assign clear_word = bucket_bits_r[clear_class][i_clear_zone][group_of(i_clear_bucket)];
  assign clear_was_set = clear_word[offset_of(i_clear_bucket)];

  // Merge the sets issued with the search
  pick_t issue_set_pick;

  always_comb begin
    issue_set_pick = '0;
    for (int i = 0; i < NUM_SET_PORTS; i++) begin
      pick_t port_pick;
      port_pick.pos = position(i_search_cur_zone, i_set_zone[i], i_set_bucket[i]);
      port_pick.valid = i_set_valid[i] && (set_class[i] == search_class) &&
          (port_pick.pos >= start_pos);
      issue_set_pick = earlier(issue_set_pick, port_pick);
    end
  end

  logic                          locate_valid_r;
  logic       [SEARCH_TAG_W-1:0] locate_tag_r;
  class_idx_t                    locate_class_r;
  logic                          locate_cur_zone_r;
  pos_t                          locate_start_pos_r;
  logic                          locate_found_r;
  logic                          locate_zone_r;
  group_t                        locate_group_r;
  logic                          locate_in_start_r;
  way_word_t                     locate_start_word_r;
  pick_t                         locate_set_pick_r;
  logic                          locate_clear_valid_r;
  class_idx_t                    locate_clear_class_r;
  logic                          locate_clear_zone_r;
  logic       [    BUCKET_W-1:0] locate_clear_bucket_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locate_valid_r <= 1'b0;
    end else begin
      locate_valid_r <= i_search_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_search_valid) begin
      locate_tag_r          <= i_search_tag;
      locate_class_r        <= search_class;
      locate_cur_zone_r     <= i_search_cur_zone;
      locate_start_pos_r    <= start_pos;
      locate_found_r        <= locate_found;
      locate_zone_r         <= locate_zone;
      locate_group_r        <= locate_group;
      locate_in_start_r     <= start_hit;
      locate_start_word_r   <= start_word;
      locate_set_pick_r     <= issue_set_pick;
      locate_clear_valid_r  <= i_clear_valid && clear_was_set;
      locate_clear_class_r  <= clear_class;
      locate_clear_zone_r   <= i_clear_zone;
      locate_clear_bucket_r <= i_clear_bucket;
    end
  end

  // Resolve stage
  // Restore a bit cleared in the locate cycle, because the search must not see
  // that clear but the bitmap already has.
  way_word_t resolve_word;
  logic      clear_restore;

  group_t    clear_group;

  assign clear_group = group_of(locate_clear_bucket_r);
  assign clear_restore = locate_clear_valid_r && (locate_clear_class_r == locate_class_r) &&
      (locate_clear_zone_r == locate_zone_r) && (clear_group == locate_group_r);

  always_comb begin
    if (locate_in_start_r) begin
      resolve_word = locate_start_word_r;
    end else begin
      resolve_word = bucket_bits_r[locate_class_r][locate_zone_r][locate_group_r];
      if (clear_restore) begin
        resolve_word[offset_of(locate_clear_bucket_r)] = 1'b1;
      end
    end
  end

  // Order the sets in flight while the bitmap word is read, so that only one
  // compare follows the priority encoder
  pick_t flight_pick;
  pick_t bitmap_pick;
  pick_t resolve_pick;

  always_comb begin
    flight_pick = locate_set_pick_r;
    for (int i = 0; i < NUM_SET_PORTS; i++) begin
      pick_t port_pick;
      port_pick.pos = position(locate_cur_zone_r, i_set_zone[i], i_set_bucket[i]);
      port_pick.valid = i_set_valid[i] && (set_class[i] == locate_class_r) &&
          (port_pick.pos >= locate_start_pos_r);
      flight_pick = earlier(flight_pick, port_pick);
    end
  end

  assign bitmap_pick.valid = locate_found_r;
  assign bitmap_pick.pos = position(
      locate_cur_zone_r, locate_zone_r, {locate_group_r, first_set(resolve_word)}
  );
  assign resolve_pick = earlier(flight_pick, bitmap_pick);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_result_valid <= 1'b0;
    end else begin
      o_result_valid <= locate_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (locate_valid_r) begin
      o_result_found  <= resolve_pick.valid;
      o_result_zone   <= resolve_pick.pos[BUCKET_W] ^ locate_cur_zone_r;
      o_result_bucket <= resolve_pick.pos[BUCKET_W-1:0];
      o_result_tag    <= locate_tag_r;
    end
  end

`ifndef SYNTHESIS

  // Check the parameters
  if ((2 ** BUCKET_W != BUCKETS_PER_ZONE) || (BUCKETS_PER_ZONE < 32) ||
      (BUCKETS_PER_ZONE > 4096)) begin : g_bad_buckets
    $error("BUCKETS_PER_ZONE must be a power of two from 32 to 4096");
  end
  if ((NUM_CLASSES < 1) || (NUM_CLASSES > MAX_CLASSES)) begin : g_bad_classes
    $error("NUM_CLASSES must be from 1 to %0d", MAX_CLASSES);
  end

  // Check class numbers
  for (genvar i = 0; i < NUM_SET_PORTS; i++) begin : g_set_check
    a_set_class_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_set_valid[i] |-> (32'(i_set_class[i]) < NUM_CLASSES));
  end

  property p_clear_class_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_clear_valid |-> (32'(i_clear_class) < NUM_CLASSES);
  endproperty
  a_clear_class_in_range :
  assert property (p_clear_class_in_range);

  property p_search_class_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_search_valid |-> (32'(i_search_class) < NUM_CLASSES);
  endproperty
  a_search_class_in_range :
  assert property (p_search_class_in_range);

  // Check summaries against the bitmap
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_summary_check
    for (genvar z = 0; z < NUM_ZONES; z++) begin : g_zone
      for (genvar b = 0; b < NUM_BLOCKS; b++) begin : g_block
        logic [GROUPS_PER_BLOCK-1:0] group_any;
        for (genvar g = 0; g < GROUPS_PER_BLOCK; g++) begin : g_group
          assign group_any[g] = |bucket_bits_r[c][z][b*GROUPS_PER_BLOCK+g];
        end

        a_group_summary :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            group_bits_r[c][z][b] == group_any);

        a_block_summary :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            block_bits_r[c][z][b] == |group_any);
      end
    end
  end

  // Capture the bitmap of the searched class in zone order, with the sets
  // issued in the search cycle and the next one. A direct scan of it gives the
  // expected result.
  localparam int unsigned ORDER_W = NUM_ZONES * BUCKETS_PER_ZONE;

  logic [ORDER_W-1:0] issue_order;
  logic [ORDER_W-1:0] locate_order_r;
  logic [ORDER_W-1:0] locate_order_sets;
  logic [ORDER_W-1:0] result_order_r;
  pos_t               result_start_pos_r;
  logic               result_cur_zone_r;

  always_comb begin
    issue_order = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      issue_order[g*WAYS+:WAYS] = bucket_bits_r[search_class][i_search_cur_zone][g];
      issue_order[BUCKETS_PER_ZONE+g*WAYS+:WAYS] = bucket_bits_r[search_class][!i_search_cur_zone][g];
    end
    for (int i = 0; i < NUM_SET_PORTS; i++) begin
      if (i_set_valid[i] && (set_class[i] == search_class)) begin
        issue_order[position(i_search_cur_zone, i_set_zone[i], i_set_bucket[i])] = 1'b1;
      end
    end
  end

  always_comb begin
    locate_order_sets = locate_order_r;
    for (int i = 0; i < NUM_SET_PORTS; i++) begin
      if (i_set_valid[i] && (set_class[i] == locate_class_r)) begin
        locate_order_sets[position(locate_cur_zone_r, i_set_zone[i], i_set_bucket[i])] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_search_valid) begin
      locate_order_r <= issue_order;
    end
    if (locate_valid_r) begin
      result_order_r     <= locate_order_sets;
      result_start_pos_r <= locate_start_pos_r;
      result_cur_zone_r  <= locate_cur_zone_r;
    end
  end

  logic [ORDER_W-1:0] result_candidates;
  logic [ORDER_W-1:0] result_first;
  logic [ORDER_W-1:0] result_onehot;
  logic [ORDER_W-1:0] result_before;
  pos_t               result_pos;

  assign result_pos = {o_result_zone != result_cur_zone_r, o_result_bucket};
  assign result_candidates = result_order_r & ~((ORDER_W'(1) << result_start_pos_r) - 1'b1);
  assign result_first = result_candidates & (~result_candidates + 1'b1);
  assign result_onehot = ORDER_W'(1) << result_pos;
  assign result_before = result_onehot - 1'b1;

  // Check the result is set and at or after the start
  a_result_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_result_valid && o_result_found) |->
      ((result_order_r & result_onehot) != '0) && (result_pos >= result_start_pos_r));

  // Check nothing is set from the start to the result
  a_result_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_result_valid && o_result_found) |-> ((result_candidates & result_before) == '0));

  // Check a miss has nothing set from the start on
  a_result_miss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_result_valid && !o_result_found) |-> (result_candidates == '0));

  // Check the result is the direct scan
  a_result_earliest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid |->
      (o_result_found ? (result_first == result_onehot) : (result_first == '0)));

`endif

endmodule

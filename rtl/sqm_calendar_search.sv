// Calendar first-set search

module sqm_calendar_search
  import sqm_pkg::*;
#(
    parameter  int unsigned NUM_CLASSES      = 8,
    parameter  int unsigned BUCKETS_PER_ZONE = 4096,
    parameter  int unsigned SEARCH_TAG_W     = 8,
    parameter  int unsigned NUM_SET_PORTS    = 2,
    localparam int unsigned BUCKET_W         = $clog2(BUCKETS_PER_ZONE),
    localparam int unsigned WAYS             = 16,
    localparam int unsigned LEAF_BITS        = 2 * WAYS,
    localparam int unsigned NUM_GROUPS       = BUCKETS_PER_ZONE / WAYS,
    localparam int unsigned GROUPS_PER_BLOCK = (NUM_GROUPS < WAYS) ? NUM_GROUPS : WAYS,
    localparam int unsigned NUM_BLOCKS       = NUM_GROUPS / GROUPS_PER_BLOCK,
    localparam int unsigned NUM_PLANES       = NUM_CLASSES * 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_PLANES-1:0][NUM_GROUPS-1:0][       LEAF_BITS-1:0] i_leaf_words,
    input logic [NUM_PLANES-1:0][NUM_BLOCKS-1:0][GROUPS_PER_BLOCK-1:0] i_group_words,
    input logic [NUM_PLANES-1:0][NUM_BLOCKS-1:0]                       i_block_words,

    input logic                     i_set_valid [NUM_SET_PORTS],
    input class_id_t                i_set_class [NUM_SET_PORTS],
    input logic                     i_set_zone  [NUM_SET_PORTS],
    input logic      [BUCKET_W-1:0] i_set_bucket[NUM_SET_PORTS],
    input logic                     i_set_half  [NUM_SET_PORTS],

    input logic                     i_clear_valid,
    // Class IDs carry the widest width of every build, and the search uses the low bits.
    /* verilator lint_off UNUSEDSIGNAL */
    input class_id_t                i_clear_class,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     i_clear_zone,
    input logic      [BUCKET_W-1:0] i_clear_bucket,
    input logic                     i_clear_half,

    input logic                         i_search_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input class_id_t                    i_search_class,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         i_search_cur_zone,
    input logic                         i_search_start_zone,
    input logic      [    BUCKET_W-1:0] i_search_start_bucket,
    input logic                         i_search_start_half,
    input logic      [SEARCH_TAG_W-1:0] i_search_tag,

    output logic                    o_result_valid,
    output logic                    o_result_found,
    output logic                    o_result_zone,
    output logic [    BUCKET_W-1:0] o_result_bucket,
    output logic                    o_result_half,
    output logic [SEARCH_TAG_W-1:0] o_result_tag
);

  // Summary geometry
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned LEAF_W = WAY_W + 1;
  localparam int unsigned GROUP_W = BUCKET_W - WAY_W;
  localparam int unsigned GROUP_IN_BLOCK_W = $clog2(GROUPS_PER_BLOCK);
  localparam int unsigned BLOCK_BITS = GROUP_W - GROUP_IN_BLOCK_W;
  localparam int unsigned BLOCK_W = (BLOCK_BITS > 0) ? BLOCK_BITS : 1;
  localparam int unsigned CLASS_IDX_W = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1;
  localparam int unsigned PLANE_W = CLASS_IDX_W + 1;
  localparam int unsigned POS_W = BUCKET_W + 2;
  localparam int unsigned GROUP_POS_W = POS_W - LEAF_W;
  localparam int unsigned NUM_CANDIDATES = NUM_SET_PORTS + 1;

  typedef logic [WAYS-1:0] way_word_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [LEAF_BITS-1:0] leaf_word_t;
  typedef logic [LEAF_W-1:0] leaf_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [CLASS_IDX_W-1:0] class_idx_t;
  typedef logic [PLANE_W-1:0] plane_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [GROUP_POS_W-1:0] group_pos_t;
  typedef logic [NUM_GROUPS-1:0][LEAF_BITS-1:0] plane_leaf_t;
  typedef logic [NUM_BLOCKS-1:0][GROUPS_PER_BLOCK-1:0] plane_groups_t;
  typedef logic [NUM_BLOCKS-1:0] plane_blocks_t;

  typedef struct packed {
    logic valid;
    pos_t pos;
  } pick_t;

  // Keep the halves at or above a leaf bit
  function automatic leaf_word_t mask_from(input leaf_t leaf);
    return leaf_word_t'({LEAF_BITS{1'b1}} << leaf);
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

  // Leaf bits hold the two halves of a bucket side by side, the lower first
  function automatic leaf_t leaf_of(input logic [BUCKET_W-1:0] bucket, input logic half);
    return {bucket[WAY_W-1:0], half};
  endfunction

  function automatic block_t block_of(input group_t group);
    return block_t'((GROUP_W + 1)'(group) >> GROUP_IN_BLOCK_W);
  endfunction

  function automatic way_t group_in_block(input group_t group);
    return way_t'(group);
  endfunction

  function automatic group_pos_t group_pos_of(input pos_t pos);
    return pos[POS_W-1:LEAF_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Blocks narrower than 16 groups exist only when there is a single block, so
  // truncating the concatenation drops only unused way bits.
  function automatic group_t group_at(input block_t block, input way_t way);
    return group_t'({block, way});
  endfunction

  // Zone-order position relative to the current zone
  function automatic pos_t position(input logic cur_zone, input logic zone,
                                    input logic [BUCKET_W-1:0] bucket, input logic half);
    return {zone != cur_zone, bucket, half};
  endfunction

  function automatic leaf_word_t leaf_decode(input leaf_t leaf);
    for (int index = 0; index < LEAF_BITS; index++) begin
      leaf_decode[index] = (leaf == leaf_t'(index));
    end
  endfunction

  // Pick the earliest valid candidate, ties to the lower index. Every pair is
  // compared in parallel, so the pick costs one compare level.
  function automatic pick_t earliest(input pick_t candidate[NUM_CANDIDATES]);
    earliest = '0;
    for (int i = NUM_CANDIDATES - 1; i >= 0; i--) begin
      logic wins;
      wins = candidate[i].valid;
      for (int j = 0; j < NUM_CANDIDATES; j++) begin
        if (j < i) begin
          wins &= !candidate[j].valid || (candidate[i].pos < candidate[j].pos);
        end else if (j > i) begin
          wins &= !candidate[j].valid || (candidate[i].pos <= candidate[j].pos);
        end
      end
      if (wins) begin
        earliest = candidate[i];
      end
    end
  endfunction

  // Locate stage
  class_idx_t search_class;
  plane_t     start_plane;
  plane_t     other_plane;
  group_t     start_group;
  leaf_t      start_leaf;
  block_t     start_block;
  pos_t       start_pos;

  assign search_class = class_idx_t'(i_search_class);
  assign start_plane = {search_class, i_search_start_zone};
  assign other_plane = {search_class, !i_search_start_zone};
  assign start_group = group_of(i_search_start_bucket);
  assign start_leaf = leaf_of(i_search_start_bucket, i_search_start_half);
  assign start_block = block_of(start_group);
  assign start_pos = position(
      i_search_cur_zone, i_search_start_zone, i_search_start_bucket, i_search_start_half
  );

  // Select the words of the searched class and zones
  plane_leaf_t   start_plane_words;
  leaf_word_t    start_bits;
  plane_groups_t start_plane_groups;
  plane_groups_t other_plane_groups;
  plane_blocks_t start_plane_blocks;
  plane_blocks_t other_plane_blocks;

  sqm_calendar_mux #(
      .WIDTH     (NUM_GROUPS * LEAF_BITS),
      .NUM_INPUTS(NUM_PLANES),
      .SELECT_W  (PLANE_W)
  ) u_start_plane_mux (
      .i_data  (i_leaf_words),
      .i_select(start_plane),
      .o_data  (start_plane_words)
  );

  sqm_calendar_mux #(
      .WIDTH     (LEAF_BITS),
      .NUM_INPUTS(NUM_GROUPS),
      .SELECT_W  (GROUP_W)
  ) u_start_word_mux (
      .i_data  (start_plane_words),
      .i_select(start_group),
      .o_data  (start_bits)
  );

  sqm_calendar_mux #(
      .WIDTH     (NUM_GROUPS),
      .NUM_INPUTS(NUM_PLANES),
      .SELECT_W  (PLANE_W)
  ) u_start_groups_mux (
      .i_data  (i_group_words),
      .i_select(start_plane),
      .o_data  (start_plane_groups)
  );

  sqm_calendar_mux #(
      .WIDTH     (NUM_GROUPS),
      .NUM_INPUTS(NUM_PLANES),
      .SELECT_W  (PLANE_W)
  ) u_other_groups_mux (
      .i_data  (i_group_words),
      .i_select(other_plane),
      .o_data  (other_plane_groups)
  );

  sqm_calendar_mux #(
      .WIDTH     (NUM_BLOCKS),
      .NUM_INPUTS(NUM_PLANES),
      .SELECT_W  (PLANE_W)
  ) u_start_blocks_mux (
      .i_data  (i_block_words),
      .i_select(start_plane),
      .o_data  (start_plane_blocks)
  );

  sqm_calendar_mux #(
      .WIDTH     (NUM_BLOCKS),
      .NUM_INPUTS(NUM_PLANES),
      .SELECT_W  (PLANE_W)
  ) u_other_blocks_mux (
      .i_data  (i_block_words),
      .i_select(other_plane),
      .o_data  (other_plane_blocks)
  );

  // Mask the start half within its group
  leaf_word_t start_word;
  logic       start_hit;

  assign start_word = start_bits & mask_from(start_leaf);
  assign start_hit  = |start_word;

  // Mask the start group within its block
  logic      [GROUPS_PER_BLOCK-1:0] start_groups;
  way_word_t                        block_word;
  logic                             block_hit;
  way_t                             block_way;
  group_t                           block_group;

  sqm_calendar_mux #(
      .WIDTH     (GROUPS_PER_BLOCK),
      .NUM_INPUTS(NUM_BLOCKS),
      .SELECT_W  (BLOCK_W)
  ) u_start_block_mux (
      .i_data  (start_plane_groups),
      .i_select(start_block),
      .o_data  (start_groups)
  );

  assign block_word = way_word_t'(start_groups) & mask_after(group_in_block(start_group));
  assign block_hit  = |block_word;

  sqm_first_set #(
      .WIDTH(WAYS)
  ) u_block_first (
      .i_word (block_word),
      .o_index(block_way)
  );

  assign block_group = group_at(start_block, block_way);

  // Mask the start block within its zone, then descend
  way_word_t                        zone_word;
  logic                             zone_hit;
  // A zone of fewer than 16 blocks leaves the upper bits of the block search
  // unused.
  /* verilator lint_off UNUSEDSIGNAL */
  way_t                             zone_block_way;
  /* verilator lint_on UNUSEDSIGNAL */
  block_t                           zone_block;
  logic      [GROUPS_PER_BLOCK-1:0] zone_groups;
  way_t                             zone_group_way;
  group_t                           zone_group;

  assign zone_word = way_word_t'(start_plane_blocks) & mask_after(way_t'(start_block));
  assign zone_hit  = |zone_word;

  sqm_first_set #(
      .WIDTH(WAYS)
  ) u_zone_block_first (
      .i_word (zone_word),
      .o_index(zone_block_way)
  );

  assign zone_block = block_t'(zone_block_way);

  sqm_calendar_mux #(
      .WIDTH     (GROUPS_PER_BLOCK),
      .NUM_INPUTS(NUM_BLOCKS),
      .SELECT_W  (BLOCK_W)
  ) u_zone_block_mux (
      .i_data  (start_plane_groups),
      .i_select(zone_block),
      .o_data  (zone_groups)
  );

  sqm_first_set #(
      .WIDTH(WAYS)
  ) u_zone_group_first (
      .i_word (way_word_t'(zone_groups)),
      .o_index(zone_group_way)
  );

  assign zone_group = group_at(zone_block, zone_group_way);

  // Search the other zone only from the current one
  logic                          wrap_hit;
  /* verilator lint_off UNUSEDSIGNAL */
  way_t                          wrap_block_way;
  /* verilator lint_on UNUSEDSIGNAL */
  block_t                        wrap_block;
  logic   [GROUPS_PER_BLOCK-1:0] wrap_groups;
  way_t                          wrap_group_way;
  group_t                        wrap_group;

  assign wrap_hit = (i_search_start_zone == i_search_cur_zone) && (|other_plane_blocks);

  sqm_first_set #(
      .WIDTH(WAYS)
  ) u_wrap_block_first (
      .i_word (way_word_t'(other_plane_blocks)),
      .o_index(wrap_block_way)
  );

  assign wrap_block = block_t'(wrap_block_way);

  sqm_calendar_mux #(
      .WIDTH     (GROUPS_PER_BLOCK),
      .NUM_INPUTS(NUM_BLOCKS),
      .SELECT_W  (BLOCK_W)
  ) u_wrap_block_mux (
      .i_data  (other_plane_groups),
      .i_select(wrap_block),
      .o_data  (wrap_groups)
  );

  sqm_first_set #(
      .WIDTH(WAYS)
  ) u_wrap_group_first (
      .i_word (way_word_t'(wrap_groups)),
      .o_index(wrap_group_way)
  );

  assign wrap_group = group_at(wrap_block, wrap_group_way);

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
      locate_zone  = !i_search_start_zone;
      locate_group = wrap_group;
    end else begin
      locate_found = 1'b0;
    end
  end

  // Note a clear in the searched class
  // A clear always names a set half, so its bit was set when the search was
  // issued and can be restored without reading its old value.
  logic clear_in_class;

  assign clear_in_class = i_clear_valid && (class_idx_t'(i_clear_class) == search_class);

  // Take the earliest set issued with the search
  pick_t issue_set_pick;

  always_comb begin
    pick_t issue_candidate[NUM_CANDIDATES];
    issue_candidate[NUM_SET_PORTS] = '0;
    for (int port = 0; port < NUM_SET_PORTS; port++) begin
      issue_candidate[port].pos =
          position(i_search_cur_zone, i_set_zone[port], i_set_bucket[port], i_set_half[port]);
      issue_candidate[port].valid = i_set_valid[port] &&
          (class_idx_t'(i_set_class[port]) == search_class) &&
          (issue_candidate[port].pos >= start_pos);
    end
    issue_set_pick = earliest(issue_candidate);
  end

  logic                          locate_valid_r;
  logic       [SEARCH_TAG_W-1:0] locate_tag_r;
  class_idx_t                    locate_class_r;
  logic                          locate_cur_zone_r;
  pos_t                          locate_start_pos_r;
  logic                          locate_found_r;
  logic                          locate_zone_r;
  group_t                        locate_group_r;
  leaf_word_t                    locate_mask_r;
  pick_t                         locate_set_pick_r;
  logic                          locate_clear_valid_r;
  logic                          locate_clear_zone_r;
  logic       [    BUCKET_W-1:0] locate_clear_bucket_r;
  logic                          locate_clear_half_r;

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
      locate_mask_r         <= start_hit ? mask_from(start_leaf) : '1;
      locate_set_pick_r     <= issue_set_pick;
      locate_clear_valid_r  <= clear_in_class;
      locate_clear_zone_r   <= i_clear_zone;
      locate_clear_bucket_r <= i_clear_bucket;
      locate_clear_half_r   <= i_clear_half;
    end
  end

  // Resolve stage
  group_pos_t locate_group_pos;

  assign locate_group_pos = {locate_zone_r != locate_cur_zone_r, locate_group_r};

  // Read the located word from the bitmap, which holds every set issued before
  // the locate cycle
  plane_leaf_t locate_plane_words;
  leaf_word_t  locate_bits;

  sqm_calendar_mux #(
      .WIDTH     (NUM_GROUPS * LEAF_BITS),
      .NUM_INPUTS(NUM_PLANES),
      .SELECT_W  (PLANE_W)
  ) u_locate_plane_mux (
      .i_data  (i_leaf_words),
      .i_select({locate_class_r, locate_zone_r}),
      .o_data  (locate_plane_words)
  );

  sqm_calendar_mux #(
      .WIDTH     (LEAF_BITS),
      .NUM_INPUTS(NUM_GROUPS),
      .SELECT_W  (GROUP_W)
  ) u_locate_word_mux (
      .i_data  (locate_plane_words),
      .i_select(locate_group_r),
      .o_data  (locate_bits)
  );

  // Restore a bit cleared in the locate cycle, because the search must not see
  // that clear but the bitmap already has
  group_t     restore_group;
  logic       clear_restore;
  leaf_word_t restore_bits;

  assign restore_group = group_of(locate_clear_bucket_r);
  assign clear_restore = locate_clear_valid_r && (locate_clear_zone_r == locate_zone_r) &&
      (restore_group == locate_group_r);

  always_comb begin
    restore_bits = '0;
    if (clear_restore) begin
      restore_bits = leaf_decode(leaf_of(locate_clear_bucket_r, locate_clear_half_r));
    end
  end

  // Sort the set ports against the located group. A set inside it is merged
  // into the word, and one before it competes with the set picked in the
  // locate cycle. That set is in the bitmap or on a port by now, so it
  // competes only when it lies before the located group.
  pick_t      ahead_candidate[NUM_CANDIDATES];
  leaf_word_t flight_bits;

  always_comb begin
    flight_bits = '0;
    for (int port = 0; port < NUM_SET_PORTS; port++) begin
      pos_t port_pos;
      logic port_class;
      port_pos =
          position(locate_cur_zone_r, i_set_zone[port], i_set_bucket[port], i_set_half[port]);
      port_class = i_set_valid[port] && (class_idx_t'(i_set_class[port]) == locate_class_r);
      ahead_candidate[port].pos = port_pos;
      ahead_candidate[port].valid = port_class && (port_pos >= locate_start_pos_r) &&
          (!locate_found_r || (group_pos_of(port_pos) < locate_group_pos));
      if (port_class && (group_pos_of(port_pos) == locate_group_pos)) begin
        flight_bits |= leaf_decode(leaf_of(i_set_bucket[port], i_set_half[port]));
      end
    end
    ahead_candidate[NUM_SET_PORTS].pos = locate_set_pick_r.pos;
    ahead_candidate[NUM_SET_PORTS].valid = locate_set_pick_r.valid &&
        (!locate_found_r || (group_pos_of(locate_set_pick_r.pos) < locate_group_pos));
  end

  // Find the first half of the located word, unless a set lies before it
  leaf_word_t resolve_word;
  leaf_t      resolve_leaf;
  pick_t      ahead_pick;
  pick_t      resolve_pick;

  assign resolve_word = (locate_bits | restore_bits | flight_bits) & locate_mask_r;

  sqm_first_set #(
      .WIDTH(LEAF_BITS)
  ) u_resolve_first (
      .i_word (resolve_word),
      .o_index(resolve_leaf)
  );

  assign ahead_pick = earliest(ahead_candidate);

  always_comb begin
    resolve_pick = ahead_pick;
    if (!ahead_pick.valid) begin
      resolve_pick.valid = locate_found_r;
      resolve_pick.pos   = {locate_group_pos, resolve_leaf};
    end
  end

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
      o_result_zone   <= resolve_pick.pos[BUCKET_W+1] ^ locate_cur_zone_r;
      o_result_bucket <= resolve_pick.pos[BUCKET_W:1];
      o_result_half   <= resolve_pick.pos[0];
      o_result_tag    <= locate_tag_r;
    end
  end

`ifndef SYNTHESIS

  // Check that a located group holds a bit
  a_located_word_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (locate_valid_r && locate_found_r) |-> (resolve_word != '0));

`endif

endmodule

// Calendar bitmaps and first-set search

module sqm_calendar
  import sqm_pkg::*;
#(
    parameter  int unsigned NUM_CLASSES      = 8,
    parameter  int unsigned BUCKETS_PER_ZONE = 4096,
    parameter  int unsigned SEARCH_TAG_W     = 8,
    localparam int unsigned BUCKET_W         = $clog2(BUCKETS_PER_ZONE),
    localparam int unsigned NUM_SET_PORTS    = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                     i_set_valid [NUM_SET_PORTS],
    input class_id_t                i_set_class [NUM_SET_PORTS],
    input logic                     i_set_zone  [NUM_SET_PORTS],
    input logic      [BUCKET_W-1:0] i_set_bucket[NUM_SET_PORTS],
    input logic                     i_set_half  [NUM_SET_PORTS],

    input logic                     i_clear_valid,
    input class_id_t                i_clear_class,
    input logic                     i_clear_zone,
    input logic      [BUCKET_W-1:0] i_clear_bucket,
    input logic                     i_clear_half,

    input logic                         i_search_valid,
    input class_id_t                    i_search_class,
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
    output logic [SEARCH_TAG_W-1:0] o_result_tag,

    output logic [NUM_CLASSES-1:0] o_nonempty
);

  // Summary geometry
  localparam int unsigned NUM_ZONES = 2;
  localparam int unsigned WAYS = 16;
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned LEAF_BITS = 2 * WAYS;
  localparam int unsigned LEAF_W = WAY_W + 1;
  localparam int unsigned GROUP_W = BUCKET_W - WAY_W;
  localparam int unsigned NUM_GROUPS = 2 ** GROUP_W;
  localparam int unsigned GROUP_IN_BLOCK_W = (GROUP_W < WAY_W) ? GROUP_W : WAY_W;
  localparam int unsigned GROUPS_PER_BLOCK = 2 ** GROUP_IN_BLOCK_W;
  localparam int unsigned BLOCK_BITS = GROUP_W - GROUP_IN_BLOCK_W;
  localparam int unsigned NUM_BLOCKS = 2 ** BLOCK_BITS;
  localparam int unsigned CLASS_IDX_W = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1;
  localparam int unsigned NUM_PLANES = NUM_CLASSES * NUM_ZONES;
  localparam int unsigned POS_W = BUCKET_W + 2;

  typedef logic [LEAF_BITS-1:0] leaf_word_t;
  typedef logic [LEAF_W-1:0] leaf_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [CLASS_IDX_W-1:0] class_idx_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [NUM_GROUPS-1:0][LEAF_BITS-1:0] plane_leaf_t;
  typedef logic [NUM_BLOCKS-1:0][GROUPS_PER_BLOCK-1:0] plane_groups_t;
  typedef logic [NUM_BLOCKS-1:0] plane_blocks_t;

  // Split bucket numbers into their fields. Each helper takes the whole
  // number and keeps its own field.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic group_t group_of(input logic [BUCKET_W-1:0] bucket);
    return bucket[BUCKET_W-1:WAY_W];
  endfunction

  // Leaf bits hold the two halves of a bucket side by side, the lower first
  function automatic leaf_t leaf_of(input logic [BUCKET_W-1:0] bucket, input logic half);
    return {bucket[WAY_W-1:0], half};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Zone-order position relative to the current zone
  function automatic pos_t position(input logic cur_zone, input logic zone,
                                    input logic [BUCKET_W-1:0] bucket, input logic half);
    return {zone != cur_zone, bucket, half};
  endfunction

  // Decode a class and zone, valid only for a class that exists
  function automatic logic [NUM_PLANES-1:0] plane_decode(
      input logic valid, input class_id_t class_id, input logic zone);
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      plane_decode[plane] = valid && (32'(class_id) == plane / NUM_ZONES) &&
          (zone == 1'(plane % NUM_ZONES));
    end
  endfunction

  function automatic logic [NUM_GROUPS-1:0] group_decode(input group_t group);
    for (int index = 0; index < NUM_GROUPS; index++) begin
      group_decode[index] = (group == group_t'(index));
    end
  endfunction

  function automatic leaf_word_t leaf_decode(input leaf_t leaf);
    for (int index = 0; index < LEAF_BITS; index++) begin
      leaf_decode[index] = (leaf == leaf_t'(index));
    end
  endfunction

  // Register the sets before they reach the planes. The walker forms them late in the
  // cycle, and each one fans out to every word enable. The search merges a pending set at
  // every level that it reads, so it sees each set in the cycle that issued it.
  logic                     pending_valid [NUM_SET_PORTS];
  class_id_t                pending_class [NUM_SET_PORTS];
  logic                     pending_zone  [NUM_SET_PORTS];
  logic      [BUCKET_W-1:0] pending_bucket[NUM_SET_PORTS];
  logic                     pending_half  [NUM_SET_PORTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int port = 0; port < NUM_SET_PORTS; port++) begin
        pending_valid[port] <= 1'b0;
      end
    end else begin
      pending_valid <= i_set_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    pending_class  <= i_set_class;
    pending_zone   <= i_set_zone;
    pending_bucket <= i_set_bucket;
    pending_half   <= i_set_half;
  end

  // Decode the write ports
  logic       [NUM_PLANES-1:0] set_plane   [NUM_SET_PORTS];
  logic       [NUM_GROUPS-1:0] set_group   [NUM_SET_PORTS];
  leaf_word_t                  set_bit     [NUM_SET_PORTS];
  logic       [NUM_PLANES-1:0] clear_plane;
  logic       [NUM_GROUPS-1:0] clear_group;
  leaf_word_t                  clear_bit;

  for (genvar port = 0; port < NUM_SET_PORTS; port++) begin : g_set_decode
    assign set_plane[port] = plane_decode(
        pending_valid[port], pending_class[port], pending_zone[port]
    );
    assign set_group[port] = group_decode(group_of(pending_bucket[port]));
    assign set_bit[port] = leaf_decode(leaf_of(pending_bucket[port], pending_half[port]));
  end

  assign clear_plane = plane_decode(i_clear_valid, i_clear_class, i_clear_zone);
  assign clear_group = group_decode(group_of(i_clear_bucket));
  assign clear_bit   = leaf_decode(leaf_of(i_clear_bucket, i_clear_half));

  // Bitmap planes, one per class and zone
  plane_leaf_t   [NUM_PLANES-1:0] leaf_words;
  plane_groups_t [NUM_PLANES-1:0] group_words;
  plane_blocks_t [NUM_PLANES-1:0] block_words;

  for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : g_plane
    logic set_hit[NUM_SET_PORTS];

    for (genvar port = 0; port < NUM_SET_PORTS; port++) begin : g_port
      assign set_hit[port] = set_plane[port][plane];
    end

    sqm_calendar_plane #(
        .NUM_GROUPS      (NUM_GROUPS),
        .GROUPS_PER_BLOCK(GROUPS_PER_BLOCK),
        .NUM_SET_PORTS   (NUM_SET_PORTS)
    ) u_plane (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_set_hit    (set_hit),
        .i_set_group  (set_group),
        .i_set_bit    (set_bit),
        .i_clear_hit  (clear_plane[plane]),
        .i_clear_group(clear_group),
        .i_clear_bit  (clear_bit),
        .o_leaf_words (leaf_words[plane]),
        .o_group_words(group_words[plane]),
        .o_block_word (block_words[plane])
    );
  end

  // Class status, counting a pending set
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      o_nonempty[c] = |{block_words[c*NUM_ZONES], block_words[c*NUM_ZONES+1]};
      for (int port = 0; port < NUM_SET_PORTS; port++) begin
        if (pending_valid[port] && (32'(pending_class[port]) == c)) begin
          o_nonempty[c] = 1'b1;
        end
      end
    end
  end

  // Give the search the sets of this cycle and the pending ones
  localparam int unsigned NUM_SEARCH_SETS = 2 * NUM_SET_PORTS;

  logic                     search_set_valid [NUM_SEARCH_SETS];
  class_id_t                search_set_class [NUM_SEARCH_SETS];
  logic                     search_set_zone  [NUM_SEARCH_SETS];
  logic      [BUCKET_W-1:0] search_set_bucket[NUM_SEARCH_SETS];
  logic                     search_set_half  [NUM_SEARCH_SETS];

  always_comb begin
    for (int port = 0; port < NUM_SET_PORTS; port++) begin
      search_set_valid[port]                = i_set_valid[port];
      search_set_class[port]                = i_set_class[port];
      search_set_zone[port]                 = i_set_zone[port];
      search_set_bucket[port]               = i_set_bucket[port];
      search_set_half[port]                 = i_set_half[port];
      search_set_valid[NUM_SET_PORTS+port]  = pending_valid[port];
      search_set_class[NUM_SET_PORTS+port]  = pending_class[port];
      search_set_zone[NUM_SET_PORTS+port]   = pending_zone[port];
      search_set_bucket[NUM_SET_PORTS+port] = pending_bucket[port];
      search_set_half[NUM_SET_PORTS+port]   = pending_half[port];
    end
  end

  // First-set search
  sqm_calendar_search #(
      .NUM_CLASSES     (NUM_CLASSES),
      .BUCKETS_PER_ZONE(BUCKETS_PER_ZONE),
      .SEARCH_TAG_W    (SEARCH_TAG_W),
      .NUM_SET_PORTS   (NUM_SEARCH_SETS)
  ) u_search (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_leaf_words         (leaf_words),
      .i_group_words        (group_words),
      .i_block_words        (block_words),
      .i_set_valid          (search_set_valid),
      .i_set_class          (search_set_class),
      .i_set_zone           (search_set_zone),
      .i_set_bucket         (search_set_bucket),
      .i_set_half           (search_set_half),
      .i_clear_valid        (i_clear_valid),
      .i_clear_class        (i_clear_class),
      .i_clear_zone         (i_clear_zone),
      .i_clear_bucket       (i_clear_bucket),
      .i_clear_half         (i_clear_half),
      .i_search_valid       (i_search_valid),
      .i_search_class       (i_search_class),
      .i_search_cur_zone    (i_search_cur_zone),
      .i_search_start_zone  (i_search_start_zone),
      .i_search_start_bucket(i_search_start_bucket),
      .i_search_start_half  (i_search_start_half),
      .i_search_tag         (i_search_tag),
      .o_result_valid       (o_result_valid),
      .o_result_found       (o_result_found),
      .o_result_zone        (o_result_zone),
      .o_result_bucket      (o_result_bucket),
      .o_result_half        (o_result_half),
      .o_result_tag         (o_result_tag)
  );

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

  // Check that a clear names a set half, which the search's restore relies on
  logic clear_pending_set;

  always_comb begin
    clear_pending_set = 1'b0;
    for (int port = 0; port < NUM_SET_PORTS; port++) begin
      clear_pending_set |= pending_valid[port] && (pending_class[port] == i_clear_class) &&
          (pending_zone[port] == i_clear_zone) && (pending_bucket[port] == i_clear_bucket) &&
          (pending_half[port] == i_clear_half);
    end
  end

  a_clear_of_set_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_clear_valid && (32'(i_clear_class) < NUM_CLASSES)) |-> clear_pending_set ||
      leaf_words[{class_idx_t'(i_clear_class), i_clear_zone}][group_of(
      i_clear_bucket
  )][leaf_of(
      i_clear_bucket, i_clear_half
  )]);

  // Capture the bitmap of the searched class in zone order, with the sets
  // issued in the search cycle and the next one. A direct scan of it gives the
  // expected result.
  localparam int unsigned ORDER_W = NUM_ZONES * BUCKETS_PER_ZONE * 2;

  // The order vectors hold every half of both zones, 16,384 bits at full
  // size, so their zero fills pass the replication limit of Verilator's lint.
  /* verilator lint_off WIDTHCONCAT */

  logic                     order_valid_r;
  class_idx_t               order_class_r;
  logic                     order_cur_zone_r;
  pos_t                     order_start_pos_r;
  logic       [ORDER_W-1:0] issue_order;
  logic       [ORDER_W-1:0] locate_order_r;
  logic       [ORDER_W-1:0] locate_order_sets;
  logic       [ORDER_W-1:0] result_order_r;
  pos_t                     result_start_pos_r;
  logic                     result_cur_zone_r;

  always_comb begin
    issue_order = '0;
    if (32'(i_search_class) < NUM_CLASSES) begin
      issue_order = {
        leaf_words[{class_idx_t'(i_search_class), !i_search_cur_zone}],
        leaf_words[{class_idx_t'(i_search_class), i_search_cur_zone}]
      };
    end
    for (int i = 0; i < NUM_SEARCH_SETS; i++) begin
      if (search_set_valid[i] && (search_set_class[i] == i_search_class)) begin
        issue_order[position(i_search_cur_zone, search_set_zone[i], search_set_bucket[i],
                             search_set_half[i])] = 1'b1;
      end
    end
  end

  always_comb begin
    locate_order_sets = locate_order_r;
    for (int i = 0; i < NUM_SET_PORTS; i++) begin
      if (i_set_valid[i] && (class_idx_t'(i_set_class[i]) == order_class_r)) begin
        locate_order_sets[
            position(order_cur_zone_r, i_set_zone[i], i_set_bucket[i], i_set_half[i])] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    order_valid_r <= i_rst_n && i_search_valid;
    if (i_search_valid) begin
      locate_order_r <= issue_order;
      order_class_r <= class_idx_t'(i_search_class);
      order_cur_zone_r <= i_search_cur_zone;
      order_start_pos_r <= position(
          i_search_cur_zone, i_search_start_zone, i_search_start_bucket, i_search_start_half
      );
    end
    if (order_valid_r) begin
      result_order_r     <= locate_order_sets;
      result_start_pos_r <= order_start_pos_r;
      result_cur_zone_r  <= order_cur_zone_r;
    end
  end

  logic [ORDER_W-1:0] result_candidates;
  logic [ORDER_W-1:0] result_first;
  logic [ORDER_W-1:0] result_onehot;
  logic [ORDER_W-1:0] result_before;
  pos_t               result_pos;

  assign result_pos = {o_result_zone != result_cur_zone_r, o_result_bucket, o_result_half};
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
  /* verilator lint_on WIDTHCONCAT */

`endif

endmodule

// Calendar search proof harness

module calendar_proof
  import sqm_pkg::*;
#(
    parameter  int unsigned NUM_CLASSES      = 2,
    parameter  int unsigned BUCKETS_PER_ZONE = 64,
    localparam int unsigned BUCKET_W         = $clog2(BUCKETS_PER_ZONE),
    localparam int unsigned CLASS_IDX_W      = $clog2(NUM_CLASSES),
    localparam int unsigned TAG_W            = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [              1:0] set_valid,
    input logic [2*CLASS_IDX_W-1:0] set_class,
    input logic [              1:0] set_zone,
    input logic [   2*BUCKET_W-1:0] set_bucket,
    input logic [              1:0] set_half,

    input logic                   clear_valid,
    input logic [CLASS_IDX_W-1:0] clear_class,
    input logic                   clear_zone,
    input logic [   BUCKET_W-1:0] clear_bucket,
    input logic                   clear_half,

    input logic                   search_valid,
    input logic [CLASS_IDX_W-1:0] search_class,
    input logic                   search_cur_zone,
    input logic                   search_start_zone,
    input logic [   BUCKET_W-1:0] search_start_bucket,
    input logic                   search_start_half,
    input logic [      TAG_W-1:0] search_tag
);

  localparam int unsigned ZONE_POSITIONS = 2 * BUCKETS_PER_ZONE;
  localparam int unsigned ORDER_W = 2 * ZONE_POSITIONS;
  localparam int unsigned POS_W = BUCKET_W + 2;

  typedef logic [ORDER_W-1:0] order_t;

  // Design under proof
  logic                        dut_set_valid [2];
  class_id_t                   dut_set_class [2];
  logic                        dut_set_zone  [2];
  logic      [   BUCKET_W-1:0] dut_set_bucket[2];
  logic                        dut_set_half  [2];
  logic                        result_valid;
  logic                        result_found;
  logic                        result_zone;
  logic      [   BUCKET_W-1:0] result_bucket;
  logic                        result_half;
  logic      [      TAG_W-1:0] result_tag;
  logic      [NUM_CLASSES-1:0] nonempty;

  for (genvar i = 0; i < 2; i++) begin : g_port
    assign dut_set_valid[i]  = set_valid[i];
    assign dut_set_class[i]  = class_id_t'(set_class[i*CLASS_IDX_W+:CLASS_IDX_W]);
    assign dut_set_zone[i]   = set_zone[i];
    assign dut_set_bucket[i] = set_bucket[i*BUCKET_W+:BUCKET_W];
    assign dut_set_half[i]   = set_half[i];
  end

  sqm_calendar #(
      .NUM_CLASSES     (NUM_CLASSES),
      .BUCKETS_PER_ZONE(BUCKETS_PER_ZONE),
      .SEARCH_TAG_W    (TAG_W)
  ) u_calendar (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_set_valid          (dut_set_valid),
      .i_set_class          (dut_set_class),
      .i_set_zone           (dut_set_zone),
      .i_set_bucket         (dut_set_bucket),
      .i_set_half           (dut_set_half),
      .i_clear_valid        (clear_valid),
      .i_clear_class        (class_id_t'(clear_class)),
      .i_clear_zone         (clear_zone),
      .i_clear_bucket       (clear_bucket),
      .i_clear_half         (clear_half),
      .i_search_valid       (search_valid),
      .i_search_class       (class_id_t'(search_class)),
      .i_search_cur_zone    (search_cur_zone),
      .i_search_start_zone  (search_start_zone),
      .i_search_start_bucket(search_start_bucket),
      .i_search_start_half  (search_start_half),
      .i_search_tag         (search_tag),
      .o_result_valid       (result_valid),
      .o_result_found       (result_found),
      .o_result_zone        (result_zone),
      .o_result_bucket      (result_bucket),
      .o_result_half        (result_half),
      .o_result_tag         (result_tag),
      .o_nonempty           (nonempty)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Reference bitmap, one bit per zone * 2B + 2 * bucket + half
  order_t ref_bits[NUM_CLASSES];
  order_t ref_next[NUM_CLASSES];

  always_comb begin
    ref_next = ref_bits;
    if (clear_valid) begin
      ref_next[clear_class][{clear_zone, clear_bucket, clear_half}] = 1'b0;
    end
    for (int i = 0; i < 2; i++) begin
      if (set_valid[i]) begin
        ref_next[set_class[i*CLASS_IDX_W+:CLASS_IDX_W]][{
          set_zone[i], set_bucket[i*BUCKET_W+:BUCKET_W], set_half[i]
        }] = 1'b1;
      end
    end
  end

  // Clear only a set half, as the calendar requires
  always_comb begin
    if (rst_n && clear_valid) begin
      assume (ref_bits[clear_class][{clear_zone, clear_bucket, clear_half}]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_bits <= '{default: '0};
    end else begin
      ref_bits <= ref_next;
    end
  end

  // Sets of one class in zone order
  function automatic order_t class_sets(input logic [CLASS_IDX_W-1:0] class_id,
                                        input logic cur_zone);
    order_t bits;
    bits = '0;
    for (int i = 0; i < 2; i++) begin
      if (set_valid[i] && (set_class[i*CLASS_IDX_W+:CLASS_IDX_W] == class_id)) begin
        bits[{set_zone[i]!=cur_zone, set_bucket[i*BUCKET_W+:BUCKET_W], set_half[i]}] = 1'b1;
      end
    end
    return bits;
  endfunction

  // Follow each search with its bitmap and the sets in flight
  logic                     locate_valid;
  logic   [CLASS_IDX_W-1:0] locate_class;
  logic                     locate_cur_zone;
  logic   [      POS_W-1:0] locate_start;
  logic   [      TAG_W-1:0] locate_tag;
  order_t                   locate_bits;
  logic                     result_expected;
  logic                     result_cur_zone;
  logic   [      POS_W-1:0] result_start;
  logic   [      TAG_W-1:0] result_expected_tag;
  order_t                   result_bits;
  order_t                   issue_order;

  assign issue_order = search_cur_zone ?
      {ref_bits[search_class][ZONE_POSITIONS-1:0], ref_bits[search_class][ORDER_W-1:ZONE_POSITIONS]} :
      ref_bits[search_class];

  always_ff @(posedge clk) begin
    locate_valid <= rst_n && search_valid;
    locate_class <= search_class;
    locate_cur_zone <= search_cur_zone;
    locate_start <= {search_start_zone != search_cur_zone, search_start_bucket, search_start_half};
    locate_tag <= search_tag;
    locate_bits <= issue_order | class_sets(search_class, search_cur_zone);
    result_expected <= rst_n && locate_valid;
    result_cur_zone <= locate_cur_zone;
    result_start <= locate_start;
    result_expected_tag <= locate_tag;
    result_bits <= locate_bits | class_sets(locate_class, locate_cur_zone);
  end

  // Scan directly for the first set position at or after the start
  logic             scan_found;
  logic [POS_W-1:0] scan_pos;

  always_comb begin
    scan_found = 1'b0;
    scan_pos   = '0;
    for (int p = ORDER_W - 1; p >= 0; p--) begin
      if (result_bits[p] && (POS_W'(p) >= result_start)) begin
        scan_found = 1'b1;
        scan_pos   = POS_W'(p);
      end
    end
  end

  // Check the search against the scan
  always_comb begin
    if (started && rst_n) begin
      assert (result_valid == result_expected);
      if (result_expected) begin
        assert (result_found == scan_found);
        assert (result_tag == result_expected_tag);
        if (scan_found) begin
          assert (result_zone == (scan_pos[BUCKET_W+1] ^ result_cur_zone));
          assert (result_bucket == scan_pos[BUCKET_W:1]);
          assert (result_half == scan_pos[0]);
        end
      end
    end
  end

  // Place the pending sets of the calendar in the reference order
  order_t pending_bits[NUM_CLASSES];

  always_comb begin
    pending_bits = '{default: '0};
    for (int i = 0; i < 2; i++) begin
      if (u_calendar.pending_valid[i]) begin
        pending_bits[u_calendar.pending_class[i][CLASS_IDX_W-1:0]][{
          u_calendar.pending_zone[i], u_calendar.pending_bucket[i], u_calendar.pending_half[i]
        }] = 1'b1;
      end
    end
  end

  // Check the bitmap with its pending sets, the class status and the summaries
  always_comb begin
    if (started) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int z = 0; z < 2; z++) begin
          for (int g = 0; g < BUCKETS_PER_ZONE / 16; g++) begin
            assert ((u_calendar.leaf_words[c*2+z][g] |
                     pending_bits[c][z*ZONE_POSITIONS+g*32+:32]) ==
                    ref_bits[c][z*ZONE_POSITIONS+g*32+:32]);
            assert (u_calendar.group_words[c*2+z][0][g] == (|u_calendar.leaf_words[c*2+z][g]));
          end
          assert (u_calendar.block_words[c*2+z] == (|u_calendar.group_words[c*2+z][0]));
        end
        assert (nonempty[c] == (ref_bits[c] != '0));
      end
    end
  end

endmodule

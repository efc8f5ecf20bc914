// Departure, removal and head windows

module sqm_departure
  import sqm_pkg::*;
  import sqm_departure_pkg::*;
#(
    parameter  int unsigned NUM_CLASSES       = 8,
    parameter  int unsigned BUCKETS_PER_ZONE  = 4096,
    parameter  int unsigned HEAD_WINDOW_DEPTH = 8,
    parameter  int unsigned SEARCH_TAG_W      = 8,
    localparam int unsigned BUCKET_W          = $clog2(BUCKETS_PER_ZONE)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,
    input logic i_slot_phase,
    input due_t i_cycle,

    // Admission
    input  adm_cand_t                   i_cand,
    input  logic                        i_take,
    input  logic                        i_lookup_valid,
    input  flow_id_t                    i_lookup_flow,
    input  logic                        i_weight_valid,
    input  flow_id_t                    i_weight_flow,
    input  weight_t                     i_weight,
    input  logic                        i_admit,
    input  logic                        i_invalid_discard,
    input  logic                        i_discard_due,
    input  logic                        i_discard_threshold,
    input  class_id_t                   i_victim_class,
    output logic                        o_step1_valid,
    output class_id_t                   o_step1_class,
    output cells_t                      o_step1_cells,
    output logic      [NUM_CLASSES-1:0] o_nonempty_after_step1,
    output logic      [NUM_CLASSES-1:0] o_step1_onehot,
    output logic      [NUM_CLASSES-1:0] o_head_visible,
    output cells_t                      o_head_cells          [NUM_CLASSES],
    output logic                        o_tx_credit,
    output logic                        o_removed_valid,
    output class_id_t                   o_removed_class,
    output cells_t                      o_removed_cells,

    // Discard queue
    output logic      o_invalid_take,
    output logic      o_pushout_take,
    output logic      o_invalid_valid,
    output out_desc_t o_invalid_desc,
    output logic      o_pushout_valid,
    output out_desc_t o_pushout_desc,

    // Transmit queue
    output logic      o_tx_valid,
    input  logic      i_tx_ready,
    output out_desc_t o_tx_desc,

    // Virtual time
    output logic      o_vt_step1_valid,
    output class_id_t o_vt_step1_class,
    output finish_t   o_vt_step1_finish,
    output logic      o_vt_step1_empty,
    output class_id_t o_vt_stamp_class,
    output finish_t   o_vt_stamp_prev_finish,
    output epoch_t    o_vt_stamp_prev_epoch,
    output logic      o_vt_stamp_prev_valid,
    output product_t  o_vt_stamp_product,
    input  finish_t   i_vt_stamp_finish,
    input  position_t i_vt_stamp_position,
    output logic      o_vt_step3_valid,
    output class_id_t o_vt_step3_class,
    output finish_t   o_vt_step3_finish,
    output logic      o_vt_step3_empty,
    output class_id_t o_vt_restamp_class,
    output finish_t   o_vt_restamp_base,
    output product_t  o_vt_restamp_product,
    input  finish_t   i_vt_restamp_finish,
    input  position_t i_vt_restamp_position,
    output class_id_t o_vt_removed_class,
    input  epoch_t    i_vt_removed_epoch,
    output logic      o_vt_walker_mul_valid,
    output length_t   o_vt_walker_mul_length,
    output weight_t   o_vt_walker_mul_weight,
    input  logic      i_vt_walker_mul_valid,
    input  product_t  i_vt_walker_mul_product,
    output logic      o_vt_prefetch_mul_valid,
    output length_t   o_vt_prefetch_mul_length,
    output weight_t   o_vt_prefetch_mul_weight,
    input  logic      i_vt_prefetch_mul_valid,
    input  product_t  i_vt_prefetch_mul_product,
    input  logic      i_vt_zone                [NUM_CLASSES],
    input  logic      i_vt_zone_after          [NUM_CLASSES],
    input  logic      i_vt_zone_flip           [NUM_CLASSES],

    // Queue memory
    output logic        o_cfg_rd_en,
    output flow_id_t    o_cfg_rd_flow,
    // Only the weight is taken from the candidate flow entry.
    /* verilator lint_off UNUSEDSIGNAL */
    input  flow_cfg_t   i_cfg_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        o_state_rd_en,
    output flow_id_t    o_state_rd_flow,
    input  flow_state_t i_state_rd_data,
    output logic        o_state_wr_en,
    output flow_id_t    o_state_wr_flow,
    output flow_state_t o_state_wr_data,
    output logic        o_desc_rd_en,
    output desc_id_t    o_desc_rd_addr,
    input  desc_t       i_desc_rd_data,
    output logic        o_desc_wr_en,
    output desc_id_t    o_desc_wr_addr,
    output desc_t       o_desc_wr_data,
    output logic        o_link_rd_en,
    output desc_id_t    o_link_rd_addr,
    input  desc_link_t  i_link_rd_data,
    output logic        o_link_wr_en,
    output desc_id_t    o_link_wr_addr,
    output desc_link_t  o_link_wr_data,
    output logic        o_free_pop,
    output logic        o_free_push,
    output desc_id_t    o_free_push_desc,
    input  desc_id_t    i_free_head,
    input  logic        i_free_empty,
    output logic        o_tq_rd_en,
    output flow_id_t    o_tq_rd_flow,
    input  tq_entry_t   i_tq_rd_data,
    output logic        o_tq_wr_en,
    output flow_id_t    o_tq_wr_flow,
    output tq_entry_t   o_tq_wr_data,
    output logic        o_tql_rd_en,
    output flow_id_t    o_tql_rd_flow,
    input  flow_id_t    i_tql_rd_data,
    output logic        o_tql_wr_en,
    output flow_id_t    o_tql_wr_flow,
    output flow_id_t    o_tql_wr_data,
    output logic        o_first_rd_en,
    output class_id_t   o_first_rd_class,
    output position_t   o_first_rd_position,
    input  flow_id_t    i_first_rd_data,
    output logic        o_first_wr_en,
    output class_id_t   o_first_wr_class,
    output position_t   o_first_wr_position,
    output flow_id_t    o_first_wr_data,
    output logic        o_last_rd_en,
    output class_id_t   o_last_rd_class,
    output position_t   o_last_rd_position,
    input  flow_id_t    i_last_rd_data,
    output logic        o_wlast_rd_en,
    output class_id_t   o_wlast_rd_class,
    output position_t   o_wlast_rd_position,
    input  flow_id_t    i_wlast_rd_data,
    output logic        o_last_wr_en,
    output class_id_t   o_last_wr_class,
    output position_t   o_last_wr_position,
    output flow_id_t    o_last_wr_data,

    // Calendar
    output logic                         o_set_valid          [2],
    output class_id_t                    o_set_class          [2],
    output logic                         o_set_zone           [2],
    output logic      [    BUCKET_W-1:0] o_set_bucket         [2],
    output logic                         o_clear_valid,
    output class_id_t                    o_clear_class,
    output logic                         o_clear_zone,
    output logic      [    BUCKET_W-1:0] o_clear_bucket,
    output logic                         o_search_valid,
    output class_id_t                    o_search_class,
    output logic                         o_search_cur_zone,
    output logic                         o_search_start_zone,
    output logic      [    BUCKET_W-1:0] o_search_start_bucket,
    output logic      [SEARCH_TAG_W-1:0] o_search_tag,
    input  logic                         i_result_valid,
    input  logic                         i_result_found,
    input  logic                         i_result_zone,
    input  logic      [    BUCKET_W-1:0] i_result_bucket,
    // The tag carries the class in its low bits.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [SEARCH_TAG_W-1:0] i_result_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output class_id_t                    o_probe_class        [2],
    output logic                         o_probe_zone         [2],
    output logic      [    BUCKET_W-1:0] o_probe_bucket       [2],
    input  logic                         i_probe_set          [2],

    // Counters and status
    output slot_events_t                   o_events,
    output logic         [NUM_CLASSES-1:0] o_class_nonempty
);

  localparam int unsigned WINDOW_COUNT_W = $clog2(HEAD_WINDOW_DEPTH + 1);
  localparam int unsigned CLASS_COUNT_W = FLOW_W + 1;
  localparam int unsigned REL_W = BUCKET_W + 1;

  typedef logic [REL_W-1:0] rel_t;
  typedef logic [CLASS_COUNT_W-1:0] class_count_t;

  // Tag of a product in flight
  typedef struct packed {
    logic           valid;
    logic           refresh;
    class_id_t      class_id;
    flow_id_t flow;
    desc_id_t       next_desc;
    weight_t        weight;
  } product_tag_t;

  logic                               phase_a;
  logic                               phase_b;

  // Head windows
  logic                               fetch_req             [NUM_CLASSES];
  flow_id_t                           fetch_flow            [NUM_CLASSES];
  position_t                          fetch_position        [NUM_CLASSES];
  logic                               fetch_valid           [NUM_CLASSES];
  logic                               search_req            [NUM_CLASSES];
  position_t                          search_start          [NUM_CLASSES];
  logic                               search_grant          [NUM_CLASSES];
  logic                               result_valid          [NUM_CLASSES];
  logic                               result_accept         [NUM_CLASSES];
  logic                               first_valid           [NUM_CLASSES];
  logic                               fill_valid            [NUM_CLASSES];
  logic                               product_valid         [NUM_CLASSES] [2];
  product_fill_t                      product_fill          [          2];
  logic                               remove                [NUM_CLASSES];
  logic                               restart               [NUM_CLASSES];
  logic                               insert_valid          [NUM_CLASSES] [2];
  window_entry_t                      insert_entry          [          2];
  logic                               append_valid          [NUM_CLASSES];
  append_t                            append;
  logic                               head_valid            [NUM_CLASSES];
  window_entry_t                      head                  [NUM_CLASSES];
  due_t                               head_due              [NUM_CLASSES];
  logic          [WINDOW_COUNT_W-1:0] window_count          [NUM_CLASSES];

  // Phase A decision
  logic                               edd_valid;
  class_id_t                          edd_class;
  logic                               depart;
  logic                               pushout;
  logic                               removal;
  class_id_t                          removal_class;
  // Only some fields of the held entry and candidate are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  window_entry_t                      removal_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               removal_head_valid;
  logic                               prefetch;
  length_t                            departing_length;
  logic                               departing_next;
  class_count_t                       class_count_r         [NUM_CLASSES];
  class_count_t                       class_count_nxt       [NUM_CLASSES];

  logic                               fetch_any;
  flow_id_t                           fetch_next_flow;
  position_t                          fetch_next_position;
  class_id_t                          fetch_class;
  logic                               search_any;
  class_id_t                          search_class;
  class_id_t                          result_class;
  logic                               result_taken;

  logic                               depart_r;
  logic                               pushout_r;
  class_id_t                          removal_class_r;
  logic                               admit_r;
  logic                               invalid_r;
  logic                               threshold_r;
  // Only some fields of the held entry and candidate are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  adm_cand_t                          cand_r;
  /* verilator lint_on UNUSEDSIGNAL */
  fetch_slot_t                        fetch_r;
  // Only some fields of the held entry and candidate are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  fetch_slot_t                        walker_fill_r;
  /* verilator lint_on UNUSEDSIGNAL */
  weight_t                            walker_weight_r;
  weight_t                            fetch_weight;
  logic                               walker_mul;
  logic                               refresh_any;
  class_id_t                          refresh_class;
  refresh_t                           refresh;
  logic                               refresh_req           [NUM_CLASSES];
  refresh_t                           refresh_list          [NUM_CLASSES];
  logic                               refresh_valid         [NUM_CLASSES];
  weight_t                            cand_weight_r;
  weight_t                            cand_product_weight_r;
  logic                               update_valid;
  flow_id_t                           update_flow;
  weight_t                            update_weight;
  logic                               tx_credit;
  out_desc_t                          tx_entry;
  logic                               weight_pop;
  logic                               first_r;
  class_id_t                          first_class_r;
  position_t                          first_position_r;

  // Phase B effects
  // Only some fields of the held entry and candidate are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  window_entry_t                      victim;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               victim_valid;
  flow_state_t                        flow_state;
  logic                               same_flow;
  logic                               new_flow;
  logic                               appended;
  logic                               admitted_pushout;
  logic                               removed;
  logic                               merge_admitted;
  logic                               continues;
  product_t                           restamp_product;
  logic                               class_empty;
  class_count_t                       removal_count;
  class_count_t                       removal_count_r;
  logic                               reuse;
  desc_id_t                           alloc_desc;
  window_entry_t                      restamp_entry;
  window_entry_t                      stamp_entry;
  insert_t                            restamp_insert;
  insert_t                            stamp_insert;
  insert_t                            ins                   [          2];
  logic                               removed_empties;

  logic                               idle_write_r;
  flow_id_t                           idle_flow_r;
  flow_state_t                        idle_state_r;
  logic                               invalidate_r;
  desc_id_t                           invalidate_desc_r;
  product_tag_t                       walker_tag_r          [          2];
  product_tag_t                       prefetch_tag_r        [          2];

  position_t                          result_position;
  fetch_t                             walker_fetch;
  flow_id_t                           first_flow;
  fill_t                              walker_fill;

  assign phase_a = i_init_done && !i_slot_phase;
  assign phase_b = i_init_done && i_slot_phase;

  // Order of a position in the zone order of a class
  function automatic rel_t rel(input position_t position, input logic zone);
    return {position.zone != zone, position.bucket[BUCKET_W-1:0]};
  endfunction

  // Head windows
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_window
    sqm_head_window #(
        .DEPTH           (HEAD_WINDOW_DEPTH),
        .BUCKETS_PER_ZONE(BUCKETS_PER_ZONE)
    ) u_window (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_phase_a           (phase_a),
        .i_phase_b           (phase_b),
        .i_zone              (i_vt_zone[c]),
        .i_zone_after        (i_vt_zone_after[c]),
        .i_zone_flip         (i_vt_zone_flip[c]),
        .o_fetch_req         (fetch_req[c]),
        .o_fetch_flow        (fetch_flow[c]),
        .o_fetch_position    (fetch_position[c]),
        .i_fetch_valid       (fetch_valid[c]),
        .i_fetch             (walker_fetch),
        .o_search_req        (search_req[c]),
        .o_search_start      (search_start[c]),
        .i_search_grant      (search_grant[c]),
        .i_result_valid      (result_valid[c]),
        .i_result_found      (i_result_found),
        .i_result_position   (result_position),
        .o_result_accept     (result_accept[c]),
        .i_first_valid       (first_valid[c]),
        .i_first_flow        (first_flow),
        .i_weight_valid      (update_valid),
        .i_weight_flow       (update_flow),
        .i_weight            (update_weight),
        .i_refresh_valid     (refresh_valid[c]),
        .i_refresh_fill      (product_fill[0]),
        .o_refresh_req       (refresh_req[c]),
        .o_refresh           (refresh_list[c]),
        .i_fill_valid        (fill_valid[c]),
        .i_fill              (walker_fill),
        .i_product_fill_valid(product_valid[c]),
        .i_product_fill      (product_fill),
        .i_remove            (remove[c]),
        .i_restart           (restart[c]),
        .i_flows             (class_count_nxt[c]),
        .i_insert_valid      (insert_valid[c]),
        .i_insert            (insert_entry),
        .i_append_valid      (append_valid[c]),
        .i_append            (append),
        .o_head_valid        (head_valid[c]),
        .o_head              (head[c]),
        .o_count             (window_count[c])
    );
    assign head_due[c] = head[c].due;
  end

  // Choose the departure by earliest due date
  sqm_edd #(
      .NUM_CLASSES(NUM_CLASSES)
  ) u_edd (
      .i_head_valid(head_valid),
      .i_head_due  (head_due),
      .i_now       (i_cycle),
      .o_valid     (edd_valid),
      .o_class     (edd_class)
  );

  assign depart = phase_a && tx_credit && edd_valid;
  assign pushout = phase_a && i_discard_due;
  assign removal = depart || pushout;
  assign removal_class = depart ? edd_class : i_victim_class;

  always_comb begin
    removal_head       = '0;
    removal_head_valid = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (removal_class == class_id_t'(c)) begin
        removal_head       = head[c];
        removal_head_valid = head_valid[c];
      end
    end
  end

  // Step-1 removal, taken from the chosen head alone
  always_comb begin
    departing_length = '0;
    departing_next   = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (edd_class == class_id_t'(c)) begin
        departing_length = head[c].length;
        departing_next   = head[c].next_valid;
      end
    end
  end

  assign o_step1_valid = depart;
  assign o_step1_class = edd_class;
  assign o_step1_cells = length_cells(departing_length);

  // Heads and credit for the admission and discard decision
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      o_step1_onehot[c] = depart && (edd_class == class_id_t'(c));
      o_head_visible[c] = head_valid[c];
      o_head_cells[c]   = length_cells(head[c].length);
    end
  end

  assign o_tx_credit = tx_credit;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      o_nonempty_after_step1[c] = (class_count_r[c] != '0);
      if (depart && (edd_class == class_id_t'(c)) && (class_count_r[c] == class_count_t'(1)) &&
          !departing_next) begin
        o_nonempty_after_step1[c] = 1'b0;
      end
      o_class_nonempty[c] = (class_count_r[c] != '0);
    end
  end

  assign o_invalid_take = phase_a && i_invalid_discard;
  assign o_pushout_take = pushout;

  // Arbitrate the walker fetch and search, fewest held entries first
  always_comb begin
    logic [WINDOW_COUNT_W-1:0] best_fetch;
    logic [WINDOW_COUNT_W-1:0] best_search;
    fetch_any    = 1'b0;
    fetch_class  = '0;
    search_any   = 1'b0;
    search_class = '0;
    best_fetch   = '0;
    best_search  = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (phase_a && fetch_req[c] && (!fetch_any || (window_count[c] < best_fetch))) begin
        fetch_any   = 1'b1;
        fetch_class = class_id_t'(c);
        best_fetch  = window_count[c];
      end
      if (search_req[c] && (!search_any || (window_count[c] < best_search))) begin
        search_any   = 1'b1;
        search_class = class_id_t'(c);
        best_search  = window_count[c];
      end
    end
    fetch_next_flow     = '0;
    fetch_next_position = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      search_grant[c] = search_any && (search_class == class_id_t'(c));
      if (fetch_class == class_id_t'(c)) begin
        fetch_next_flow     = fetch_flow[c];
        fetch_next_position = fetch_position[c];
      end
    end
  end

  // Route the search result to its class
  assign result_class = class_id_t'(i_result_tag);
  assign result_position = '{zone: i_result_zone, bucket: bucket_t'(i_result_bucket)};

  always_comb begin
    result_taken = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      result_valid[c] = i_result_valid && (result_class == class_id_t'(c));
      if (result_accept[c]) begin
        result_taken = 1'b1;
      end
    end
  end

  assign o_search_valid = search_any;
  assign o_search_class = search_class;
  assign o_search_tag   = SEARCH_TAG_W'(search_class);

  always_comb begin
    o_search_cur_zone     = 1'b0;
    o_search_start_zone   = 1'b0;
    o_search_start_bucket = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (search_class == class_id_t'(c)) begin
        o_search_cur_zone     = i_vt_zone[c];
        o_search_start_zone   = search_start[c].zone;
        o_search_start_bucket = search_start[c].bucket[BUCKET_W-1:0];
      end
    end
  end

  // Register the slot decision
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      depart_r  <= 1'b0;
      pushout_r <= 1'b0;
      admit_r   <= 1'b0;
      invalid_r <= 1'b0;
      fetch_r   <= '0;
      first_r   <= 1'b0;
    end else if (phase_a) begin
      depart_r <= depart;
      pushout_r <= pushout;
      admit_r <= i_admit;
      invalid_r <= i_invalid_discard;
      fetch_r <= '{
          valid: fetch_any,
          class_id: fetch_class,
          flow : fetch_next_flow,
          position: fetch_next_position
      };
      first_r <= result_taken;
    end
  end

  always_ff @(posedge i_clk) begin
    if (phase_a) begin
      removal_class_r  <= removal_class;
      threshold_r      <= i_discard_threshold;
      cand_r           <= i_cand;
      first_class_r    <= result_class;
      first_position_r <= result_position;
    end
  end

  // Read the candidate flow, the next packet of the removed head and the walker flow
  assign prefetch            = removal && removal_head_valid && removal_head.next_valid;
  assign o_state_rd_en       = phase_a && i_cand.valid;
  assign o_state_rd_flow     = i_cand.flow;
  assign o_cfg_rd_en         = fetch_any;
  assign o_cfg_rd_flow       = fetch_next_flow;
  assign o_tq_rd_en          = fetch_any;
  assign o_tq_rd_flow        = fetch_next_flow;
  assign o_tql_rd_en         = fetch_any;
  assign o_tql_rd_flow       = fetch_next_flow;
  assign o_wlast_rd_en       = fetch_any || (phase_b && stamp_insert.valid);
  assign o_wlast_rd_class    = phase_b ? stamp_insert.class_id : fetch_class;
  assign o_wlast_rd_position = phase_b ? stamp_insert.position : fetch_next_position;
  assign o_first_rd_en       = result_taken;
  assign o_first_rd_class    = result_class;
  assign o_first_rd_position = result_position;
  assign o_desc_rd_en        = prefetch || (phase_b && fetch_r.valid);
  assign o_desc_rd_addr      = phase_b ? i_tq_rd_data.head : removal_head.next_desc;
  assign o_link_rd_en        = o_desc_rd_en;
  assign o_link_rd_addr      = o_desc_rd_addr;
  assign o_last_rd_en        = phase_b && restamp_insert.valid;
  assign o_last_rd_class     = restamp_insert.class_id;
  assign o_last_rd_position  = restamp_insert.position;

  // Merge the removal of step 1 into the state of the admitted flow
  always_comb begin
    victim       = '0;
    victim_valid = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (removal_class_r == class_id_t'(c)) begin
        victim       = head[c];
        victim_valid = head_valid[c];
      end
    end
    flow_state = i_state_rd_data;
    same_flow  = victim_valid && (victim.flow == cand_r.flow);
    if (depart_r && same_flow && !victim.next_valid) begin
      flow_state.busy        = 1'b0;
      flow_state.prev_finish = victim.finish;
      flow_state.prev_epoch  = i_vt_removed_epoch;
      flow_state.prev_valid  = 1'b1;
    end
  end

  assign new_flow               = admit_r && !flow_state.busy;
  assign appended               = admit_r && flow_state.busy;

  assign o_vt_stamp_class       = cand_r.class_id;
  assign o_vt_stamp_prev_finish = flow_state.prev_finish;
  assign o_vt_stamp_prev_epoch  = flow_state.prev_epoch;
  assign o_vt_stamp_prev_valid  = flow_state.prev_valid;
  assign o_vt_stamp_product     = cand_r.product;
  assign o_vt_removed_class     = removal_class_r;

  // Push out the admitted packet when it became the head of the victim class
  always_comb begin
    logic zone;
    zone = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (removal_class_r == class_id_t'(c)) begin
        zone = i_vt_zone[c];
      end
    end
    admitted_pushout = pushout_r && new_flow && (cand_r.class_id == removal_class_r) &&
        (!victim_valid || (rel(i_vt_stamp_position, zone) < rel(victim.position, zone)));
  end

  assign removed = phase_b && (depart_r || pushout_r) && !admitted_pushout && victim_valid;
  assign merge_admitted = pushout_r && appended && same_flow;
  assign continues = victim.next_valid || merge_admitted;

  // Product of the next packet, possibly still in the multiplier
  always_comb begin
    restamp_product = victim.next_product;
    if (!victim.next_valid) begin
      restamp_product = cand_r.product;
    end else if (!victim.next_product_ready) begin
      restamp_product = i_vt_prefetch_mul_product;
    end
  end

  assign o_vt_restamp_class   = removal_class_r;
  assign o_vt_restamp_base    = victim.finish;
  assign o_vt_restamp_product = restamp_product;

  // Class empties after its removal
  always_comb begin
    removal_count_r = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (removal_class_r == class_id_t'(c)) begin
        removal_count_r = class_count_r[c];
      end
    end
  end

  always_comb begin
    removal_count = removal_count_r;
    if (pushout_r && new_flow && (cand_r.class_id == removal_class_r) && !admitted_pushout) begin
      removal_count = removal_count + 1'b1;
    end
    class_empty = admitted_pushout ? (removal_count == '0) :
        ((removal_count == class_count_t'(1)) && !continues);
  end

  // Step 1 never meets the pushout of an admitted packet, so it is decided on its own
  assign o_vt_step1_valid  = phase_b && depart_r && victim_valid;
  assign o_vt_step1_class  = removal_class_r;
  assign o_vt_step1_finish = victim.finish;
  assign o_vt_step1_empty  = (removal_count_r == class_count_t'(1)) && !victim.next_valid;
  assign o_vt_step3_valid  = phase_b && pushout_r && (removed || admitted_pushout);
  assign o_vt_step3_class  = removal_class_r;
  assign o_vt_step3_finish = admitted_pushout ? i_vt_stamp_finish : victim.finish;
  assign o_vt_step3_empty  = class_empty;

  // Allocate a descriptor, reusing the removed one when the list is empty
  assign reuse             = admit_r && !admitted_pushout && i_free_empty;
  assign alloc_desc        = reuse ? victim.head_desc : i_free_head;

  assign o_free_pop        = phase_b && admit_r && !admitted_pushout && !i_free_empty;
  assign o_free_push       = removed && !reuse;
  assign o_free_push_desc  = victim.head_desc;

  assign o_desc_wr_en      = phase_b && admit_r && !admitted_pushout;
  assign o_desc_wr_addr    = alloc_desc;
  assign o_desc_wr_data    = '{handle: cand_r.handle, length: cand_r.length, due: cand_r.due};

  // Link the appended packet, and clear the link of a removed packet a cycle later
  always_comb begin
    o_link_wr_en   = phase_b && appended;
    o_link_wr_addr = flow_state.tail;
    o_link_wr_data = '{valid: 1'b1, next: alloc_desc, length: cand_r.length};
    if (phase_a && invalidate_r) begin
      o_link_wr_en   = 1'b1;
      o_link_wr_addr = invalidate_desc_r;
      o_link_wr_data = '0;
    end
  end

  // Write the admitted flow state, and an idle flow a cycle later
  always_comb begin
    o_state_wr_en = phase_b && admit_r;
    o_state_wr_flow = cand_r.flow;
    o_state_wr_data = flow_state;
    o_state_wr_data.busy = 1'b1;
    o_state_wr_data.tail = alloc_desc;
    if (admitted_pushout) begin
      o_state_wr_data             = '0;
      o_state_wr_data.prev_finish = i_vt_stamp_finish;
      o_state_wr_data.prev_epoch  = i_vt_removed_epoch;
      o_state_wr_data.prev_valid  = 1'b1;
    end
    if (phase_a && idle_write_r) begin
      o_state_wr_en   = 1'b1;
      o_state_wr_flow = idle_flow_r;
      o_state_wr_data = idle_state_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_write_r <= 1'b0;
      invalidate_r <= 1'b0;
    end else if (phase_b) begin
      idle_write_r <= removed && !continues && !(admit_r && same_flow);
      invalidate_r <= removed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (phase_b) begin
      idle_flow_r              <= victim.flow;
      idle_state_r             <= '0;
      idle_state_r.prev_finish <= victim.finish;
      idle_state_r.prev_epoch  <= i_vt_removed_epoch;
      idle_state_r.prev_valid  <= 1'b1;
      invalidate_desc_r        <= victim.head_desc;
    end
  end

  // Restamp of the removed flow
  always_comb begin
    restamp_entry          = '0;
    restamp_entry.flow     = victim.flow;
    restamp_entry.position = i_vt_restamp_position;
    restamp_entry.finish   = i_vt_restamp_finish;
    restamp_entry.weight   = victim.weight;
    restamp_entry.ready    = 1'b1;
    if (victim.next_valid) begin
      restamp_entry.head_desc   = victim.next_desc;
      restamp_entry.length      = victim.next_length;
      restamp_entry.handle      = i_desc_rd_data.handle;
      restamp_entry.due         = i_desc_rd_data.due;
      restamp_entry.next_valid  = i_link_rd_data.valid;
      restamp_entry.next_desc   = i_link_rd_data.next;
      restamp_entry.next_length = i_link_rd_data.length;
      if (merge_admitted && !i_link_rd_data.valid) begin
        restamp_entry.next_valid         = 1'b1;
        restamp_entry.next_desc          = alloc_desc;
        restamp_entry.next_length        = cand_r.length;
        restamp_entry.next_product       = cand_r.product;
        restamp_entry.next_product_ready = 1'b1;
        restamp_entry.product_stale      = (cand_product_weight_r != victim.weight);
      end
    end else begin
      restamp_entry.head_desc = alloc_desc;
      restamp_entry.length    = cand_r.length;
      restamp_entry.handle    = cand_r.handle;
      restamp_entry.due       = cand_r.due;
    end
  end

  assign restamp_insert = '{
          valid: removed && continues,
          restamp: 1'b1,
          class_id: removal_class_r,
          position: i_vt_restamp_position,
          flow : victim.flow,
          finish: i_vt_restamp_finish,
          head_desc: restamp_entry.head_desc,
          weight: victim.weight,
          empty: 1'b0
      };

  // Stamp of the newly backlogged flow
  always_comb begin
    stamp_entry           = '0;
    stamp_entry.flow      = cand_r.flow;
    stamp_entry.position  = i_vt_stamp_position;
    stamp_entry.finish    = i_vt_stamp_finish;
    stamp_entry.weight    = cand_weight_r;
    stamp_entry.ready     = 1'b1;
    stamp_entry.head_desc = alloc_desc;
    stamp_entry.handle    = cand_r.handle;
    stamp_entry.length    = cand_r.length;
    stamp_entry.due       = cand_r.due;
  end

  assign stamp_insert = '{
          valid: phase_b && new_flow && !admitted_pushout,
          restamp: 1'b0,
          class_id: cand_r.class_id,
          position: i_vt_stamp_position,
          flow : cand_r.flow,
          finish: i_vt_stamp_finish,
          head_desc: alloc_desc,
          weight: cand_weight_r,
          empty: 1'b0
      };

  // Bucket tables of the inserts and walker reads
  assign removed_empties = removed && victim.is_last;

  sqm_walker #(
      .BUCKETS_PER_ZONE(BUCKETS_PER_ZONE)
  ) u_walker (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_init_done        (i_init_done),
      .i_phase_a          (phase_a),
      .i_phase_b          (phase_b),
      .i_pushout          (pushout_r),
      .i_restamp_insert   (restamp_insert),
      .i_restamp_entry    (restamp_entry),
      .i_stamp_insert     (stamp_insert),
      .i_stamp_entry      (stamp_entry),
      .i_removed_empties  (removed_empties),
      .i_removal_class    (removal_class_r),
      .i_removal_position (victim.position),
      .o_ins              (ins),
      .o_insert_entry     (insert_entry),
      .o_set_valid        (o_set_valid),
      .o_set_class        (o_set_class),
      .o_set_zone         (o_set_zone),
      .o_set_bucket       (o_set_bucket),
      .o_clear_valid      (o_clear_valid),
      .o_clear_class      (o_clear_class),
      .o_clear_zone       (o_clear_zone),
      .o_clear_bucket     (o_clear_bucket),
      .o_probe_class      (o_probe_class),
      .o_probe_zone       (o_probe_zone),
      .o_probe_bucket     (o_probe_bucket),
      .i_probe_set        (i_probe_set),
      .i_last_rd_data     (i_last_rd_data),
      .i_wlast_rd_data    (i_wlast_rd_data),
      .o_tq_wr_en         (o_tq_wr_en),
      .o_tq_wr_flow       (o_tq_wr_flow),
      .o_tq_wr_data       (o_tq_wr_data),
      .o_tql_wr_en        (o_tql_wr_en),
      .o_tql_wr_flow      (o_tql_wr_flow),
      .o_tql_wr_data      (o_tql_wr_data),
      .o_first_wr_en      (o_first_wr_en),
      .o_first_wr_class   (o_first_wr_class),
      .o_first_wr_position(o_first_wr_position),
      .o_first_wr_data    (o_first_wr_data),
      .o_last_wr_en       (o_last_wr_en),
      .o_last_wr_class    (o_last_wr_class),
      .o_last_wr_position (o_last_wr_position),
      .o_last_wr_data     (o_last_wr_data),
      .i_fetch            (fetch_r),
      .i_fetch_weight     (fetch_weight),
      .i_tq_rd_data       (i_tq_rd_data),
      .i_tql_rd_data      (i_tql_rd_data),
      .o_fetch            (walker_fetch),
      .i_first_class      (first_class_r),
      .i_first_position   (first_position_r),
      .i_first_rd_data    (i_first_rd_data),
      .o_first_flow       (first_flow)
  );

  // Weights of queued descriptors and weight writes
  sqm_departure_weight u_weight (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_phase_a            (phase_a),
      .i_phase_b            (phase_b),
      .i_weight_valid       (i_weight_valid),
      .i_weight_flow        (i_weight_flow),
      .i_weight             (i_weight),
      .i_lookup_valid       (i_lookup_valid),
      .i_lookup_flow        (i_lookup_flow),
      .i_lookup_weight      (i_cfg_rd_data.weight),
      .i_take               (weight_pop),
      .i_cand_flow          (i_cand.flow),
      .o_cand_weight        (cand_weight_r),
      .o_cand_product_weight(cand_product_weight_r),
      .o_update_valid       (update_valid),
      .o_update_flow        (update_flow),
      .o_update_weight      (update_weight)
  );

  assign weight_pop = phase_a && i_take && (i_cand.reason != REASON_UNKNOWN_FLOW);
  assign fetch_weight = (update_valid && (update_flow == fetch_r.flow)) ? update_weight :
      i_cfg_rd_data.weight;

  // Deliver the fetch and the found bucket to their class
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      fetch_valid[c] = phase_b && fetch_r.valid && (fetch_r.class_id == class_id_t'(c));
      first_valid[c] = phase_b && first_r && (first_class_r == class_id_t'(c));
    end
  end

  // Fill fetched entries with their descriptors and products
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walker_fill_r <= '0;
    end else if (phase_b) begin
      walker_fill_r <= fetch_r;
    end else begin
      walker_fill_r.valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (phase_b) begin
      walker_weight_r <= fetch_weight;
    end
  end

  assign walker_fill = '{flow : walker_fill_r.flow, head: i_desc_rd_data, next: i_link_rd_data};

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      fill_valid[c] = phase_a && walker_fill_r.valid && (walker_fill_r.class_id == class_id_t'(c));
    end
  end

  // Walker products in phase A, products for new weights in phase B
  assign walker_mul = phase_a && walker_fill_r.valid && i_link_rd_data.valid;
  assign o_vt_walker_mul_valid = walker_mul || refresh_any;
  assign o_vt_walker_mul_length = phase_a ? i_link_rd_data.length : refresh.length;
  assign o_vt_walker_mul_weight = phase_a ? walker_weight_r : refresh.weight;

  always_comb begin
    refresh_any   = 1'b0;
    refresh_class = '0;
    refresh       = '0;
    for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
      if (phase_b && refresh_req[c]) begin
        refresh_any   = 1'b1;
        refresh_class = class_id_t'(c);
        refresh       = refresh_list[c];
      end
    end
  end

  assign o_vt_prefetch_mul_valid  = restamp_insert.valid && victim.next_valid && i_link_rd_data.valid;
  assign o_vt_prefetch_mul_length = i_link_rd_data.length;
  assign o_vt_prefetch_mul_weight = victim.weight;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walker_tag_r[0]   <= '0;
      walker_tag_r[1]   <= '0;
      prefetch_tag_r[0] <= '0;
      prefetch_tag_r[1] <= '0;
    end else begin
      walker_tag_r[0] <= '{
          valid: o_vt_walker_mul_valid,
          refresh: refresh_any,
          class_id: refresh_any ? refresh_class : walker_fill_r.class_id,
          flow : refresh_any ? refresh.flow : walker_fill_r.flow,
          next_desc: refresh_any ? refresh.next_desc : i_link_rd_data.next,
          weight: o_vt_walker_mul_weight
      };
      walker_tag_r[1] <= walker_tag_r[0];
      prefetch_tag_r[0] <= '{
          valid: o_vt_prefetch_mul_valid,
          refresh: 1'b0,
          class_id: removal_class_r,
          flow : victim.flow,
          next_desc: i_link_rd_data.next,
          weight: victim.weight
      };
      prefetch_tag_r[1] <= prefetch_tag_r[0];
    end
  end

  assign product_fill[0] = '{
          flow : walker_tag_r[1].flow,
          next_desc: walker_tag_r[1].next_desc,
          weight: walker_tag_r[1].weight,
          product: i_vt_walker_mul_product
      };
  assign product_fill[1] = '{
          flow : prefetch_tag_r[1].flow,
          next_desc: prefetch_tag_r[1].next_desc,
          weight: prefetch_tag_r[1].weight,
          product: i_vt_prefetch_mul_product
      };

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      product_valid[c][0] = i_vt_walker_mul_valid && walker_tag_r[1].valid &&
          !walker_tag_r[1].refresh && (walker_tag_r[1].class_id == class_id_t'(c));
      refresh_valid[c] = i_vt_walker_mul_valid && walker_tag_r[1].valid &&
          walker_tag_r[1].refresh && (walker_tag_r[1].class_id == class_id_t'(c));
      product_valid[c][1] = i_vt_prefetch_mul_valid && prefetch_tag_r[1].valid &&
          (prefetch_tag_r[1].class_id == class_id_t'(c));
    end
  end

  // Apply the slot to the windows
  always_comb begin
    append = '{
        flow : cand_r.flow,
        desc: alloc_desc,
        length: cand_r.length,
        weight: cand_product_weight_r,
        product: cand_r.product
    };
    for (int c = 0; c < NUM_CLASSES; c++) begin
      remove[c] = removed && (removal_class_r == class_id_t'(c));
      restart[c] = phase_b && (o_vt_step1_valid || o_vt_step3_valid) && class_empty &&
          (removal_class_r == class_id_t'(c));
      for (int n = 0; n < 2; n++) begin
        insert_valid[c][n] = phase_b && ins[n].valid && (ins[n].class_id == class_id_t'(c));
      end
      append_valid[c] = phase_b && appended && !merge_admitted &&
          (cand_r.class_id == class_id_t'(c));
    end
  end

  // Count backlogged flows per class
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_count_nxt[c] = class_count_r[c] +
          class_count_t'(stamp_insert.valid && (cand_r.class_id == class_id_t'(c))) -
          class_count_t'(removed && !continues && (removal_class_r == class_id_t'(c)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        class_count_r[c] <= '0;
      end
    end else if (phase_b) begin
      class_count_r <= class_count_nxt;
    end
  end

  // Report the removal and the discards
  assign o_removed_valid = removed || (phase_b && admitted_pushout);
  assign o_removed_class = removal_class_r;
  assign o_removed_cells = admitted_pushout ? cand_r.cells : length_cells(victim.length);

  assign o_invalid_valid = phase_b && invalid_r;
  assign o_invalid_desc = '{
          handle: cand_r.handle,
          length: cand_r.length,
          flow : cand_r.flow,
          class_id: cand_r.class_id,
          reason: cand_r.reason
      };
  assign o_pushout_valid = phase_b && pushout_r && (removed || admitted_pushout);

  always_comb begin
    o_pushout_desc = '{
        handle: victim.handle,
        length: victim.length,
        flow : victim.flow,
        class_id: removal_class_r,
        reason: threshold_r ? REASON_PUSHOUT_THRESHOLD : REASON_PUSHOUT_FULL
    };
    if (admitted_pushout) begin
      o_pushout_desc.handle = cand_r.handle;
      o_pushout_desc.length = cand_r.length;
      o_pushout_desc.flow   = cand_r.flow;
    end
  end

  always_comb begin
    o_events                = '0;
    o_events.admit          = phase_b && admit_r;
    o_events.admit_class    = cand_r.class_id;
    o_events.depart         = phase_b && depart_r && removed;
    o_events.depart_class   = removal_class_r;
    o_events.pushout        = o_pushout_valid;
    o_events.pushout_class  = removal_class_r;
    o_events.invalid        = o_invalid_valid;
    o_events.invalid_class  = cand_r.class_id;
    o_events.invalid_reason = cand_r.reason;
  end

  // Transmit queue and credits
  assign tx_entry = '{
          handle: victim.handle,
          length: victim.length,
          flow : victim.flow,
          class_id: removal_class_r,
          reason: REASON_PUSHOUT_FULL
      };

  sqm_departure_tx u_tx (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_phase_b    (phase_b),
      .i_depart     (depart),
      .o_credit     (tx_credit),
      .i_entry_valid(depart_r && removed),
      .i_entry      (tx_entry),
      .o_tx_valid   (o_tx_valid),
      .i_tx_ready   (i_tx_ready),
      .o_tx_desc    (o_tx_desc)
  );

`ifndef SYNTHESIS

  // Check every class holding packets shows its head at the start of a slot
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_head_check
    property p_head_present;
      @(posedge i_clk) disable iff (!i_rst_n) (phase_a && (class_count_r[c] != '0)) |-> head_valid[c];
    endproperty
    a_head_present :
    assert property (p_head_present);
  end

  // Check each table port against its slot budget of two reads and two writes
  property p_walker_reads_in_phase_a;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_tq_rd_en || o_tql_rd_en || o_first_rd_en || o_cfg_rd_en || o_state_rd_en) |-> phase_a;
  endproperty
  a_walker_reads_in_phase_a :
  assert property (p_walker_reads_in_phase_a);

  property p_last_reads_in_phase_b;
    @(posedge i_clk) disable iff (!i_rst_n) o_last_rd_en |-> phase_b;
  endproperty
  a_last_reads_in_phase_b :
  assert property (p_last_reads_in_phase_b);

  property p_desc_reads;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_desc_rd_en |-> ((phase_a && prefetch) || (phase_b && fetch_r.valid));
  endproperty
  a_desc_reads :
  assert property (p_desc_reads);

  property p_slot_writes;
    @(posedge i_clk) disable iff (!i_rst_n)
    (!o_desc_wr_en || phase_b) && (!o_link_wr_en || (phase_b ? appended : invalidate_r)) &&
      (!o_state_wr_en || (phase_b ? admit_r : idle_write_r)) &&
      1'b1;
  endproperty
  a_slot_writes :
  assert property (p_slot_writes);

  // Check the bucket first table is read only for a found bucket
  property p_first_single;
    @(posedge i_clk) disable iff (!i_rst_n) o_first_rd_en |-> i_result_valid;
  endproperty
  a_first_single :
  assert property (p_first_single);


  // Check a removal always finds its head
  property p_removal_head;
    @(posedge i_clk) disable iff (!i_rst_n)
    (phase_b && (depart_r || pushout_r)) |-> (victim_valid || admitted_pushout);
  endproperty
  a_removal_head :
  assert property (p_removal_head);

  // Check the product of a restamp is ready
  property p_restamp_product;
    @(posedge i_clk) disable iff (!i_rst_n)
    (restamp_insert.valid && victim.next_valid && !victim.next_product_ready) |->
      (prefetch_tag_r[1].valid && (prefetch_tag_r[1].flow == victim.flow) &&
       (prefetch_tag_r[1].next_desc == victim.next_desc));
  endproperty
  a_restamp_product :
  assert property (p_restamp_product);

  // Check a reused descriptor comes from the removal of the same slot
  property p_reuse;
    @(posedge i_clk) disable iff (!i_rst_n) (phase_b && reuse) |-> (depart_r && removed);
  endproperty
  a_reuse :
  assert property (p_reuse);

  // Check search results arrive in phase A
  property p_result_phase;
    @(posedge i_clk) disable iff (!i_rst_n) i_result_valid |-> phase_a;
  endproperty
  a_result_phase :
  assert property (p_result_phase);



`endif

endmodule

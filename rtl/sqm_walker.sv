// Bucket tables of the inserts and walker reads

module sqm_walker
  import sqm_pkg::*;
  import sqm_departure_pkg::*;
#(
    parameter  int unsigned BUCKETS_PER_ZONE = 4096,
    localparam int unsigned BUCKET_W         = $clog2(BUCKETS_PER_ZONE)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,
    input logic i_phase_a,
    input logic i_phase_b,

    // Inserts of the slot and the removal before them
    input  insert_t       i_restamp_insert,
    input  window_entry_t i_restamp_entry,
    input  insert_t       i_stamp_insert,
    input  window_entry_t i_stamp_entry,
    input  logic          i_removed,
    input  flow_id_t      i_removal_flow,
    input  logic          i_removed_empties,
    input  class_id_t     i_removal_class,
    input  position_t     i_removal_position,
    output insert_t       o_ins             [2],
    output window_entry_t o_insert_entry    [2],

    // Calendar
    output logic                     o_set_valid   [2],
    output class_id_t                o_set_class   [2],
    output logic                     o_set_zone    [2],
    output logic      [BUCKET_W-1:0] o_set_bucket  [2],
    output logic                     o_set_half    [2],
    output logic                     o_clear_valid,
    output class_id_t                o_clear_class,
    output logic                     o_clear_zone,
    output logic      [BUCKET_W-1:0] o_clear_bucket,
    output logic                     o_clear_half,
    output class_id_t                o_probe_class [2],
    output logic                     o_probe_zone  [2],
    output logic      [BUCKET_W-1:0] o_probe_bucket[2],
    output logic                     o_probe_half  [2],
    input  logic                     i_probe_set   [2],

    // Table writes of the inserts, in the next slot
    input  flow_id_t  i_last_rd_data,
    input  flow_id_t  i_wlast_rd_data,
    output logic      o_tq_wr_en,
    output flow_id_t  o_tq_wr_flow,
    output tq_entry_t o_tq_wr_data,
    output logic      o_tql_wr_en,
    output flow_id_t  o_tql_wr_flow,
    output flow_id_t  o_tql_wr_data,
    output logic      o_first_wr_en,
    output class_id_t o_first_wr_class,
    output position_t o_first_wr_position,
    output flow_id_t  o_first_wr_data,
    output logic      o_last_wr_en,
    output class_id_t o_last_wr_class,
    output position_t o_last_wr_position,
    output flow_id_t  o_last_wr_data,

    // Walker fetch and found bucket
    // The valid bit is decoded per class by the departure.
    /* verilator lint_off UNUSEDSIGNAL */
    input  fetch_slot_t i_fetch,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tq_entry_t   i_tq_rd_data,
    input  flow_id_t    i_tql_rd_data,
    output fetch_t      o_fetch,
    input  class_id_t   i_first_class,
    input  position_t   i_first_position,
    input  flow_id_t    i_first_rd_data,
    output flow_id_t    o_first_flow
);

  // Insert kept for the walker reads of the next slot
  typedef struct packed {
    logic           valid;
    class_id_t      class_id;
    position_t      position;
    flow_id_t flow;
    logic           empty;
    flow_id_t       old_last;
  } recent_t;

  insert_t  ins_order       [2];
  insert_t  ins             [2];
  insert_t  ins_r           [2];
  flow_id_t old_last        [2];
  flow_id_t old_last_hold_r;
  recent_t  recent_r;
  recent_t  recent_b;
  logic     swap;
  logic     swapped_r;
  flow_id_t swapped_flow_r;
  insert_t  deferred_r;
  insert_t  write_a;
  flow_id_t tail_a;
  insert_t  write_b;

  function automatic logic same_bucket(input logic valid, input class_id_t class_a,
                                       input position_t position_a, input class_id_t class_b,
                                       input position_t position_b);
    return valid && (class_a == class_b) && (position_a == position_b);
  endfunction

  // Order the inserts: the flow stamped in the last slot goes before this slot's restamp
  always_comb begin
    ins_order[0]      = i_stamp_insert;
    ins_order[1]      = i_restamp_insert;
    o_insert_entry[0] = i_stamp_entry;
    o_insert_entry[1] = i_restamp_entry;
    for (int n = 0; n < 2; n++) begin
      o_probe_class[n]  = ins_order[n].class_id;
      o_probe_zone[n]   = ins_order[n].position.zone;
      o_probe_bucket[n] = ins_order[n].position.bucket[BUCKET_W-1:0];
      o_probe_half[n]   = ins_order[n].position.half;
      o_set_valid[n]    = i_phase_b && ins_order[n].valid;
      o_set_class[n]    = ins_order[n].class_id;
      o_set_zone[n]     = ins_order[n].position.zone;
      o_set_bucket[n]   = ins_order[n].position.bucket[BUCKET_W-1:0];
      o_set_half[n]     = ins_order[n].position.half;
    end
  end

  // Find the empty bucket halves, counting the removal and the earlier insert
  always_comb begin
    ins = ins_order;
    for (int n = 0; n < 2; n++) begin
      ins[n].empty = !i_probe_set[n] ||
          (i_removed_empties && same_bucket(ins[n].valid, ins[n].class_id, ins[n].position,
                                            i_removal_class, i_removal_position));
    end
    if (same_bucket(
            ins[0].valid, ins[0].class_id, ins[0].position, ins[1].class_id, ins[1].position
        )) begin
      ins[1].empty = 1'b0;
    end
  end

  assign o_ins          = ins;
  assign o_clear_valid  = i_phase_b && i_removed_empties;
  assign o_clear_class  = i_removal_class;
  assign o_clear_zone   = i_removal_position.zone;
  assign o_clear_bucket = i_removal_position.bucket[BUCKET_W-1:0];
  assign o_clear_half   = i_removal_position.half;

  // Keep the inserts for their table writes in the next slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ins_r[0] <= '0;
      ins_r[1] <= '0;
    end else if (i_phase_b) begin
      ins_r[0] <= ins[0];
      ins_r[1] <= ins[1];
    end
  end

  // Write a pushed-out flow's restamp after the flow stamped in its slot
  // The stamp reaches the tables a slot after the restamp of the same slot. When both land
  // in one bucket, the stamp takes the restamp's phase-B write and the restamp follows in the
  // next phase A behind it, or is dropped when the flow was removed again in between.
  assign swap = i_phase_b && ins_r[1].valid && ins_r[1].late && ins[0].valid && same_bucket(
      1'b1, ins[0].class_id, ins[0].position, ins_r[1].class_id, ins_r[1].position
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swapped_r        <= 1'b0;
      deferred_r.valid <= 1'b0;
    end else if (i_phase_b) begin
      swapped_r        <= swap;
      deferred_r       <= ins_r[1];
      deferred_r.valid <= swap && !(i_removed && (i_removal_flow == ins_r[1].flow));
      deferred_r.empty <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_phase_b) begin
      swapped_flow_r <= ins[0].flow;
    end
  end

  // Find the old bucket tail of each insert
  always_comb begin
    flow_id_t read_last[2];
    for (int n = 0; n < 2; n++) begin
      read_last[n] = ins_r[n].restamp ? i_last_rd_data : i_wlast_rd_data;
    end
    write_a = swapped_r ? deferred_r : ins_r[0];
    tail_a = swapped_r ? swapped_flow_r : read_last[0];
    old_last[0] = tail_a;
    old_last[1] = same_bucket(write_a.valid, write_a.class_id, write_a.position, ins_r[1].class_id,
                              ins_r[1].position) ? write_a.flow : read_last[1];
    write_b = ins_r[1];
    if (swap) begin
      write_b       = ins[0];
      write_b.empty = ins_r[1].empty;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_phase_a) begin
      old_last_hold_r <= old_last[1];
    end
  end

  // Write the first insert in phase A and the second in phase B
  always_comb begin
    // The restamp and late flags only select the read port and the order.
    /* verilator lint_off UNUSEDSIGNAL */
    insert_t  write;
    /* verilator lint_on UNUSEDSIGNAL */
    flow_id_t tail;
    write = i_phase_a ? write_a : write_b;
    tail  = i_phase_a ? tail_a : old_last_hold_r;
    if (!i_init_done) begin
      write.valid = 1'b0;
    end
    o_tq_wr_en          = write.valid;
    o_tq_wr_flow        = write.flow;
    o_tq_wr_data        = '{finish: write.finish, head: write.head_desc};
    o_tql_wr_en         = write.valid && !write.empty;
    o_tql_wr_flow       = tail;
    o_tql_wr_data       = write.flow;
    o_first_wr_en       = write.valid && write.empty;
    o_first_wr_class    = write.class_id;
    o_first_wr_position = write.position;
    o_first_wr_data     = write.flow;
    o_last_wr_en        = write.valid;
    o_last_wr_class     = write.class_id;
    o_last_wr_position  = write.position;
    o_last_wr_data      = write.flow;
  end

  // Keep the writes that the walker reads of this slot do not see
  // A walker read in phase A of slot k misses the phase-B write of slot k - 1 and the
  // phase-B write of slot k itself. The fetch takes its bucket last and the old tail's
  // link from these.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recent_r <= '0;
    end else if (i_phase_a) begin
      recent_r <= '{
          valid: write_a.valid,
          class_id: write_a.class_id,
          position: write_a.position,
          flow : write_a.flow,
          empty: write_a.empty,
          old_last: tail_a
      };
    end else if (i_phase_b) begin
      recent_r.valid <= 1'b0;
    end
  end

  assign recent_b = '{
          valid: i_phase_b && write_b.valid,
          class_id: write_b.class_id,
          position: write_b.position,
          flow : write_b.flow,
          empty: write_b.empty,
          old_last: old_last_hold_r
      };

  // Fetched entry with its bucket successor
  // An append of slot k itself is handled by the window, which places it behind a held tail.
  always_comb begin
    flow_id_t last;
    flow_id_t link;
    last = i_wlast_rd_data;
    link = i_tql_rd_data;
    for (int n = 0; n < 2; n++) begin
      recent_t recent;
      recent = (n == 0) ? recent_r : recent_b;
      if (recent.valid && (recent.class_id == i_fetch.class_id) &&
          (recent.position == i_fetch.position)) begin
        last = recent.flow;
        if (!recent.empty && (recent.old_last == i_fetch.flow)) begin
          link = recent.flow;
        end
      end
    end
    o_fetch = '{
        flow : i_fetch.flow,
        position: i_fetch.position,
        finish: i_tq_rd_data.finish,
        head_desc: i_tq_rd_data.head,
        link: link,
        is_last: (i_fetch.flow == last)
    };
  end

  // First flow of a found bucket
  always_comb begin
    o_first_flow = i_first_rd_data;
    for (int n = 0; n < 2; n++) begin
      // The old tail of a write is not needed for the first flow.
      /* verilator lint_off UNUSEDSIGNAL */
      recent_t recent;
      /* verilator lint_on UNUSEDSIGNAL */
      recent = (n == 0) ? recent_r : recent_b;
      if (recent.valid && recent.empty && (recent.class_id == i_first_class) &&
          (recent.position == i_first_position)) begin
        o_first_flow = recent.flow;
      end
    end
  end

endmodule

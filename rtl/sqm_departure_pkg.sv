// Scheduling core types

package sqm_departure_pkg;

  import sqm_pkg::*;

  // Widest index of every build
  localparam int unsigned DESC_MAX_W = 14;
  localparam int unsigned BUCKET_MAX_W = 12;

  typedef logic [DESC_MAX_W-1:0] desc_id_t;
  typedef logic [BUCKET_MAX_W-1:0] bucket_t;

  // Flow state table word
  typedef struct packed {
    logic     busy;
    desc_id_t tail;
    finish_t  prev_finish;
    epoch_t   prev_epoch;
    logic     prev_valid;
  } flow_state_t;

  // Descriptor table word
  typedef struct packed {
    handle_t handle;
    length_t length;
    due_t    due;
  } desc_t;

  // Descriptor link table word, with the length of the next packet
  typedef struct packed {
    logic     valid;
    desc_id_t next;
    length_t  length;
  } desc_link_t;

  // Timing queue entry table word
  typedef struct packed {
    finish_t  finish;
    desc_id_t head;
  } tq_entry_t;

  // Calendar position of a finish time, in the order of zone, bucket and half
  typedef struct packed {
    logic    zone;
    bucket_t bucket;
    logic    half;
  } position_t;

  // Flow list table word, the list that a flow is in
  typedef struct packed {
    logic      listed;
    class_id_t class_id;
    position_t position;
  } flow_list_t;

  // Head window entry
  typedef struct packed {
    flow_id_t flow;
    position_t      position;
    finish_t        finish;
    flow_id_t       link;
    logic           is_last;
    logic           ready;
    desc_id_t       head_desc;
    handle_t        handle;
    length_t        length;
    due_t           due;
    weight_t        weight;
    logic           marked;
    logic           next_valid;
    desc_id_t       next_desc;
    length_t        next_length;
    finish_t        next_finish;
    logic           next_placed;
    position_t      next_position;
    logic           after_valid;
    desc_id_t       after_desc;
    length_t        after_length;
    logic           after_ready;
    product_t       after_product;
    logic           late;
  } window_entry_t;

  // Descriptor data and weight arriving for a fetched entry
  typedef struct packed {
    flow_id_t flow;
    weight_t        weight;
    desc_t          head;
    desc_link_t     next;
  } fill_t;

  // Packet after the next one, read for a fetched entry
  typedef struct packed {
    flow_id_t flow;
    desc_id_t next_desc;
    desc_link_t after;
  } after_fill_t;

  // Product of the packet after the next one, formed after its link was read
  typedef struct packed {
    flow_id_t flow;
    desc_id_t after_desc;
    product_t product;
  } product_fill_t;

  // Finish time and position of a next packet computed ahead
  typedef struct packed {
    flow_id_t flow;
    desc_id_t next_desc;
    finish_t finish;
    position_t position;
  } chain_t;

  // Walker fetch in flight
  typedef struct packed {
    logic           valid;
    class_id_t      class_id;
    flow_id_t flow;
    position_t      position;
  } fetch_slot_t;

  // Entry fetched by the walker
  typedef struct packed {
    flow_id_t flow;
    position_t      position;
    finish_t        finish;
    desc_id_t       head_desc;
    flow_id_t       link;
    logic           is_last;
  } fetch_t;

  // Packet appended to a held flow
  typedef struct packed {
    flow_id_t flow;
    desc_id_t desc;
    length_t length;
    product_t product;
  } append_t;

  // Insert of a stamped flow into the tables
  typedef struct packed {
    logic           valid;
    logic           restamp;
    class_id_t      class_id;
    position_t      position;
    flow_id_t flow;
    finish_t        finish;
    desc_id_t       head_desc;
    logic           empty;
    logic           late;
  } insert_t;

  // Walker scanner state
  typedef enum logic [1:0] {
    SCAN_END     = 2'd0,
    SCAN_PENDING = 2'd1,
    SCAN_FLIGHT  = 2'd2
  } scan_state_e;

  // Position with its successor and its order against the two inserts of the cycle
  typedef struct packed {
    position_t  position;
    position_t  following;
    logic       has_following;
    logic [1:0] below;
    logic [1:0] above;
    logic [1:0] same;
  } mark_t;

  // Head window slot as the inserts see it, without its source
  typedef struct packed {
    logic           valid;
    flow_id_t flow;
    flow_id_t       link;
    logic           is_last;
    logic           late;
    mark_t          mark;
  } window_slot_t;

  // Walker state with marked positions
  typedef struct packed {
    logic        lister_valid;
    logic        lister_late;
    flow_id_t    lister_flow;
    mark_t       lister;
    logic [1:0]  queue_count;
    mark_t       queue_0;
    flow_id_t    queue_first_0;
    mark_t       queue_1;
    flow_id_t    queue_first_1;
    scan_state_e scan;
    position_t   scan_start;
    logic        result_pending;
    mark_t       result;
  } walk_t;

  // Zone, bucket and half of a finish time. The half is the bit below the
  // bucket index, and a shift of zero has only the lower half.
  function automatic position_t position_of(input finish_t finish, input shift_t shift,
                                            input int unsigned bucket_w);
    logic      [FIN_W+1:0] shifted;
    position_t             position;
    shifted         = {1'b0, finish, 1'b0} >> shift;
    position        = '0;
    position.half   = shifted[0];
    position.bucket = bucket_t'(shifted[BUCKET_MAX_W:1] & bucket_t'((1 << bucket_w) - 1));
    position.zone   = shifted[bucket_w+1];
    return position;
  endfunction

  // Point the scanner after a position
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic walk_t scan_after(input walk_t walk, input mark_t mark);
    walk_t result;
    result            = walk;
    result.scan_start = mark.following;
    result.scan       = mark.has_following ? SCAN_PENDING : SCAN_END;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue a found bucket at a place, moving the one held there behind it. The queue keeps two
  // buckets, so a bucket moved past the second place drops out.
  function automatic walk_t queue_found(input walk_t walk, input logic place, input mark_t mark,
                                        input flow_id_t first);
    walk_t result;
    result = walk;
    if (!place) begin
      result.queue_1       = walk.queue_0;
      result.queue_first_1 = walk.queue_first_0;
      result.queue_0       = mark;
      result.queue_first_0 = first;
    end else begin
      result.queue_1       = mark;
      result.queue_first_1 = first;
    end
    result.queue_count = (walk.queue_count == 2'd2) ? 2'd2 : walk.queue_count + 1'b1;
    return result;
  endfunction

  // Last position held or found so far
  function automatic logic last_known(input logic held, input mark_t held_mark,
                                      input logic lister_valid, input mark_t lister_mark,
                                      input logic [1:0] queue_count, input mark_t queue_0,
                                      input mark_t queue_1, output mark_t mark);
    logic known;
    known = held || lister_valid || (queue_count != '0);
    mark  = held_mark;
    if (lister_valid) begin
      mark = lister_mark;
    end
    if (queue_count == 2'd1) begin
      mark = queue_0;
    end else if (queue_count == 2'd2) begin
      mark = queue_1;
    end
    return known;
  endfunction

endpackage

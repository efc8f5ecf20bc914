// Head window and walker state of one class

module sqm_head_window
  import sqm_pkg::*;
  import sqm_departure_pkg::*;
#(
    parameter  int unsigned DEPTH            = 8,
    parameter  int unsigned BUCKETS_PER_ZONE = 4096,
    localparam int unsigned COUNT_W          = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_phase_a,
    input logic i_phase_b,

    // Zone bit before and after the removal of this slot
    input logic i_zone,
    input logic i_zone_after,
    input logic i_zone_flip,

    // Walker fetch of the next flow
    output logic      o_fetch_req,
    output flow_id_t  o_fetch_flow,
    output position_t o_fetch_position,
    input  logic      i_fetch_valid,
    input  fetch_t    i_fetch,

    // Calendar search
    output logic      o_search_req,
    output position_t o_search_start,
    input  logic      i_search_grant,
    input  logic      i_result_valid,
    input  logic      i_result_found,
    input  position_t i_result_position,
    output logic      o_result_accept,
    input  logic      i_first_valid,
    input  flow_id_t  i_first_flow,

    // Descriptor data and finish times of held entries
    input logic         i_fill_valid,
    input fill_t        i_fill,
    input logic         i_after_fill_valid,
    input after_fill_t  i_after_fill,
    input logic         i_finish_valid,
    input next_finish_t i_finish,
    input logic         i_place_valid     [2],
    input chain_t       i_place           [2],

    // Next finish time of the head, formed ahead of its removal
    input  shift_t    i_bucket_shift,
    input  flow_id_t  i_cand_flow,
    input  product_t  i_cand_product,
    output finish_t   o_chain_finish,
    output position_t o_chain_position,

    // Entry that an append extends, for the append finish time
    output logic    o_append_hit,
    output finish_t o_append_base,

    // Slot updates in phase B
    input logic                     i_remove,
    input logic                     i_restart,
    input logic          [FLOW_W:0] i_flows,
    input logic                     i_insert_valid[2],
    input window_entry_t            i_insert      [2],
    input logic                     i_append_valid,
    input append_t                  i_append,

    output logic                        o_head_valid,
    output window_entry_t               o_head,
    output logic                        o_head_valid_next,
    output logic          [        3:0] o_head_source,
    output due_t                        o_second_due,
    output logic          [COUNT_W-1:0] o_count
);


  localparam int unsigned BUCKET_W = $clog2(BUCKETS_PER_ZONE);
  localparam int unsigned REL_W = BUCKET_W + 2;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam logic [BUCKET_W-1:0] LAST_BUCKET = BUCKET_W'(BUCKETS_PER_ZONE - 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  // Every entry that a window slot can hold: the held entries, the fetched entry, two inserts
  localparam int unsigned SOURCES = DEPTH + 3;
  localparam int unsigned FETCHED = DEPTH;
  localparam int unsigned INSERTED = DEPTH + 1;

  // Sources of the next value of entry i: held entries i - 2 to i + 1, the fetch, two inserts
  localparam int unsigned ENTRY_SOURCES = 7;
  localparam int unsigned FROM_NEAR = 0;
  localparam int unsigned FROM_FETCH = 4;
  localparam int unsigned FROM_INSERT = 5;

  typedef logic [REL_W-1:0] rel_t;
  typedef logic [SOURCES-1:0] source_t;

  // Window and frontier state
  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic               lister_valid;
    flow_id_t           lister_flow;
    position_t          lister_position;
    logic [1:0]         queue_count;
    position_t          queue_position_0;
    flow_id_t           queue_first_0;
    position_t          queue_position_1;
    flow_id_t           queue_first_1;
    scan_state_e        scan;
    position_t          scan_start;
    logic               result_pending;
    position_t          result_position;
  } frontier_t;

  // Position with its successor and its order against the two inserts of the cycle
  typedef struct packed {
    position_t  position;
    position_t  following;
    logic       has_following;
    logic [1:0] below;
    logic [1:0] above;
    logic [1:0] same;
  } mark_t;

  // Window slot as the inserts see it
  typedef struct packed {
    logic           valid;
    source_t        source;
    flow_id_t flow;
    flow_id_t       link;
    logic           is_last;
    logic           late;
    mark_t          mark;
  } slot_t;

  // Walker state with marked positions
  typedef struct packed {
    logic        lister_valid;
    flow_id_t    lister_flow;
    mark_t       lister;
    logic [1:0]  queue_count;
    mark_t       queue_0;
    flow_id_t    queue_first_0;
    mark_t       queue_1;
    flow_id_t    queue_first_1;
    scan_state_e scan;
    position_t   scan_start;
    logic [1:0]  start_after;
    logic        result_pending;
    mark_t       result;
  } walk_t;

  window_entry_t             entries_r           [  DEPTH];
  window_entry_t             moved               [  DEPTH];
  logic          [DEPTH-1:0] append_next;
  logic          [DEPTH-1:0] append_after;
  window_entry_t             fetched;
  window_entry_t             inserted            [      2];
  logic          [      1:0] inserted_next;
  logic          [      1:0] inserted_after;
  window_entry_t             moved_pad           [DEPTH+3];
  logic          [DEPTH+2:0] next_pad;
  logic          [DEPTH+2:0] after_pad;
  slot_t                     placed              [  DEPTH];
  frontier_t                 state_r;
  frontier_t                 state_nxt;
  finish_t                   chain_sum;
  finish_t                   chain_finish_r;
  scan_state_e               scan_eff;
  position_t                 start_eff;
  logic                      pending_eff;
  position_t                 result_position_eff;

  // Order of a position in the zone order of the class
  function automatic rel_t rel(input position_t position, input logic zone);
    return {position.zone != zone, position.bucket[BUCKET_W-1:0], position.half};
  endfunction

  // Test for the upper half of the last bucket of a zone
  // The helper takes the whole position and tests its bucket and half.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic zone_end(input position_t position);
    return (position.bucket[BUCKET_W-1:0] == LAST_BUCKET) && position.half;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Position after a bucket half, or none past the end of the other zone
  function automatic logic next_exists(input position_t position, input logic zone);
    return !zone_end(position) || (position.zone == zone);
  endfunction

  function automatic position_t next_position(input position_t position);
    position_t result;
    result      = position;
    result.half = !position.half;
    if (zone_end(position)) begin
      result.zone   = !position.zone;
      result.bucket = '0;
    end else if (position.half) begin
      result.bucket = position.bucket + 1'b1;
    end
    return result;
  endfunction

  // Compare a position with both inserts, each compare on registers or inputs alone
  function automatic mark_t mark_of(input position_t position);
    mark_t mark;
    mark.position      = position;
    mark.following     = next_position(position);
    mark.has_following = next_exists(position, i_zone_after);
    for (int n = 0; n < 2; n++) begin
      mark.below[n] = rel(position, i_zone_after) < rel(i_insert[n].position, i_zone_after);
      mark.above[n] = rel(position, i_zone_after) > rel(i_insert[n].position, i_zone_after);
      mark.same[n]  = position == i_insert[n].position;
    end
    return mark;
  endfunction

  // Point the scanner after a position. The new start lies after an insert exactly when the
  // position does not lie before it, because the successor is the next position in zone order.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic walk_t scan_after(input walk_t walk, input mark_t mark);
    walk_t result;
    result             = walk;
    result.scan_start  = mark.following;
    result.start_after = ~mark.below;
    result.scan        = mark.has_following ? SCAN_PENDING : SCAN_END;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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

  // Take the search result and chain the next search
  always_comb begin
    scan_eff            = state_r.scan;
    start_eff           = state_r.scan_start;
    pending_eff         = state_r.result_pending;
    result_position_eff = state_r.result_position;
    o_result_accept     = 1'b0;
    if (i_phase_a && i_result_valid && (state_r.scan == SCAN_FLIGHT)) begin
      if (i_result_found) begin
        o_result_accept     = 1'b1;
        pending_eff         = 1'b1;
        result_position_eff = i_result_position;
        start_eff           = next_position(i_result_position);
        scan_eff            = next_exists(i_result_position, i_zone) ? SCAN_PENDING : SCAN_END;
      end else begin
        scan_eff = SCAN_END;
      end
    end
    o_search_req = i_phase_a && (scan_eff == SCAN_PENDING) &&
        ((32'(state_r.queue_count) + 32'(pending_eff)) < QUEUE_DEPTH);
    o_search_start = start_eff;
  end

  // Fetched entry and inserts as window entries
  always_comb begin
    fetched           = '0;
    fetched.flow      = i_fetch.flow;
    fetched.position  = i_fetch.position;
    fetched.finish    = i_fetch.finish;
    fetched.head_desc = i_fetch.head_desc;
    fetched.link      = i_fetch.link;
    fetched.is_last   = i_fetch.is_last;
    for (int n = 0; n < 2; n++) begin
      logic append_hit;
      inserted[n] = i_insert[n];
      if (!(i_insert_valid[1] && i_insert[1].late && (i_insert[n].flow == i_insert[1].flow))) begin
        inserted[n].late = 1'b0;
      end
      append_hit = i_append_valid && i_insert[n].ready && (i_insert[n].flow == i_append.flow);
      inserted_next[n] = append_hit && !i_insert[n].next_valid;
      inserted_after[n] = append_hit && i_insert[n].next_valid && !i_insert[n].after_valid;
    end
  end

  // Plan the slot: where every entry moves, the bucket links and the walker state
  always_comb begin
    frontier_t               state;
    walk_t                   walk;
    slot_t                   held        [DEPTH+1];
    slot_t                   window      [      3] [DEPTH];
    slot_t                   shifted     [  DEPTH];
    logic                    at_count    [DEPTH+1];
    slot_t                   entry;
    // Only the marks, flows and links of these slots are used.
    /* verilator lint_off UNUSEDSIGNAL */
    slot_t                   last_slot;
    slot_t                   next_slot;
    slot_t                   ahead_slot;
    mark_t                   previous;
    /* verilator lint_on UNUSEDSIGNAL */
    mark_t                   mark;
    mark_t                   fetch_mark;
    logic                    remove;
    logic                    restart;
    logic                    fetch;
    logic                    occupied;
    logic                    full;
    logic                    inserting;
    logic                    in_window;
    logic                    all_held;
    logic                    behind_tail;
    logic                    immediate;
    logic                    decided;
    logic                    first_item;
    logic                    known;
    logic                    placed_last;
    logic                    overflow;
    logic                    grow        [      2];
    logic                    flows_within[      3];
    logic                    flows_equal [      3];
    logic      [COUNT_W-1:0] count;
    logic      [  DEPTH-1:0] valid;
    logic      [  DEPTH-1:0] sorted;
    logic      [  DEPTH-1:0] last_ahead;
    logic      [  DEPTH-1:0] ahead;
    logic      [  DEPTH-1:0] at;
    logic      [  DEPTH-1:0] tail;
    logic      [  DEPTH-1:0] ends;
    logic      [  DEPTH-1:0] linked;
    logic      [  DEPTH-1:0] keep;
    logic      [  DEPTH-1:0] put;

    entry       = '0;
    last_slot   = '0;
    next_slot   = '0;
    ahead_slot  = '0;
    previous    = '0;
    mark        = '0;
    known       = 1'b0;
    occupied    = 1'b0;
    full        = 1'b0;
    inserting   = 1'b0;
    in_window   = 1'b0;
    all_held    = 1'b0;
    behind_tail = 1'b0;
    immediate   = 1'b0;
    decided     = 1'b0;
    first_item  = 1'b0;
    placed_last = 1'b0;
    overflow    = 1'b0;
    grow        = '{default: 1'b0};
    valid       = '0;
    sorted      = '0;
    ahead       = '0;
    last_ahead  = '0;
    at          = '0;
    tail        = '0;
    ends        = '0;
    linked      = '0;
    keep        = '0;
    put         = '0;
    shifted     = '{default: '0};
    window      = '{default: '0};
    state       = state_r;
    if (i_phase_a) begin
      state.scan            = scan_eff;
      state.scan_start      = start_eff;
      state.result_pending  = pending_eff;
      state.result_position = result_position_eff;
      if (o_search_req && i_search_grant) begin
        state.scan = SCAN_FLIGHT;
      end
    end

    remove  = i_phase_b && i_remove && (state_r.count != '0);
    restart = i_phase_b && i_restart;
    fetch   = i_phase_b && i_fetch_valid && !i_restart;

    // Mark the held entries
    for (int j = 0; j <= DEPTH; j++) begin
      held[j]     = '0;
      at_count[j] = COUNT_W'(j) == state_r.count;
    end
    for (int j = 0; j < DEPTH; j++) begin
      held[j].valid   = COUNT_W'(j) < state_r.count;
      held[j].source  = source_t'(1) << j;
      held[j].flow    = entries_r[j].flow;
      held[j].link    = entries_r[j].link;
      held[j].is_last = entries_r[j].is_last;
      held[j].late    = entries_r[j].late;
      held[j].mark    = mark_of(entries_r[j].position);
    end

    // Remove the head, restart an emptied class, append the fetched entry
    fetch_mark = mark_of(i_fetch.position);
    for (int k = 0; k < DEPTH; k++) begin
      window[0][k] = remove ? held[k+1] : held[k];
      if (restart) begin
        window[0][k] = '0;
      end else if (fetch && (remove ? at_count[k+1] : at_count[k])) begin
        window[0][k].valid   = 1'b1;
        window[0][k].source  = source_t'(1) << FETCHED;
        window[0][k].flow    = i_fetch.flow;
        window[0][k].link    = i_fetch.link;
        window[0][k].is_last = i_fetch.is_last;
        window[0][k].late    = 1'b0;
        window[0][k].mark    = fetch_mark;
      end
    end
    count = restart ? '0 : state_r.count - COUNT_W'(remove) + COUNT_W'(fetch);
    for (int g = 0; g < 3; g++) begin
      flows_within[g] = 32'(i_flows) <= 32'(count) + 32'(g) + 1;
      flows_equal[g]  = 32'(i_flows) == 32'(count) + 32'(g);
    end

    // Restart the walker of an emptied class
    walk.lister_valid   = state_r.lister_valid;
    walk.lister_flow    = state_r.lister_flow;
    walk.lister         = mark_of(state_r.lister_position);
    walk.queue_count    = state_r.queue_count;
    walk.queue_0        = mark_of(state_r.queue_position_0);
    walk.queue_first_0  = state_r.queue_first_0;
    walk.queue_1        = mark_of(state_r.queue_position_1);
    walk.queue_first_1  = state_r.queue_first_1;
    walk.scan           = state_r.scan;
    walk.scan_start     = state_r.scan_start;
    walk.result_pending = state_r.result_pending;
    walk.result         = mark_of(state_r.result_position);
    for (int n = 0; n < 2; n++) begin
      walk.start_after[n] = rel(state_r.scan_start, i_zone_after) >
          rel(i_insert[n].position, i_zone_after);
    end
    if (restart) begin
      walk.lister_valid   = 1'b0;
      walk.queue_count    = '0;
      walk.scan           = SCAN_END;
      walk.result_pending = 1'b0;
    end

    // Advance the lister past the fetched entry
    if (fetch) begin
      walk.lister_valid = !i_fetch.is_last;
      walk.lister_flow  = i_fetch.link;
    end

    // Move a found bucket into the lister or the queue
    if (walk.result_pending && i_first_valid && !i_restart) begin
      if (walk.queue_count == '0) begin
        walk.queue_0       = walk.result;
        walk.queue_first_0 = i_first_flow;
      end else begin
        walk.queue_1       = walk.result;
        walk.queue_first_1 = i_first_flow;
      end
      walk.queue_count    = walk.queue_count + 1'b1;
      walk.result_pending = 1'b0;
    end
    if (!walk.lister_valid && (walk.queue_count != '0)) begin
      walk.lister_valid  = 1'b1;
      walk.lister_flow   = walk.queue_first_0;
      walk.lister        = walk.queue_0;
      walk.queue_0       = walk.queue_1;
      walk.queue_first_0 = walk.queue_first_1;
      walk.queue_count   = walk.queue_count - 1'b1;
    end

    // Reissue a search in flight after a zone flip, because its zone order changed
    for (int k = 0; k < DEPTH; k++) begin
      valid[k] = window[0][k].valid;
    end
    tail      = valid & ~(valid >> 1);
    last_slot = '0;
    for (int k = 0; k < DEPTH; k++) begin
      if (tail[k]) begin
        last_slot = window[0][k];
      end
    end
    if (i_zone_flip && !i_restart) begin
      known = last_known(
        window[0][0].valid,
        last_slot.mark,
        walk.lister_valid,
        walk.lister,
        walk.queue_count,
        walk.queue_0,
        walk.queue_1,
        mark
      );
      // Either half of the last bucket counts, because a search from the
      // upper half of the other zone's last bucket ends without a wrap.
      if (walk.scan == SCAN_FLIGHT) begin
        walk.scan = SCAN_PENDING;
      end else if (known && (walk.scan == SCAN_END) &&
                   (mark.position.bucket[BUCKET_W-1:0] == LAST_BUCKET)) begin
        walk = scan_after(walk, mark);
      end
    end

    // Place the inserts in their order
    for (int n = 0; n < 2; n++) begin
      entry         = '0;
      entry.valid   = 1'b1;
      entry.source  = source_t'(1) << (INSERTED + n);
      entry.flow    = i_insert[n].flow;
      entry.link    = i_insert[n].link;
      entry.is_last = 1'b1;
      entry.late    = i_insert[n].late;
      entry.mark    = mark_of(i_insert[n].position);

      // Find the slot behind every entry that goes before the insert. A restamp of the last
      // slot's pushout follows the flow stamped in that slot.
      for (int k = 0; k < DEPTH; k++) begin
        valid[k] = window[n][k].valid;
        sorted[k] = window[n][k].valid && (window[n][k].mark.below[n] ||
            (!window[n][k].mark.above[n] && !((n == 0) && window[n][k].late)));
      end
      ahead = sorted;
      for (int k = DEPTH - 2; k >= 0; k--) begin
        ahead[k] = sorted[k] || ahead[k+1];
      end
      at         = valid & ~ahead & {ahead[DEPTH-2:0], 1'b1};
      last_ahead = ahead & ~(ahead >> 1);
      tail       = valid & ~(valid >> 1);
      ends       = ~valid & {valid[DEPTH-2:0], 1'b1};
      occupied   = valid[0];
      full       = valid[DEPTH-1];
      last_slot  = '0;
      next_slot  = '0;
      ahead_slot = '0;
      for (int k = 0; k < DEPTH; k++) begin
        if (tail[k]) begin
          last_slot = window[n][k];
        end
        if (at[k]) begin
          next_slot = window[n][k];
        end
        if (last_ahead[k]) begin
          ahead_slot = window[n][k];
        end
      end
      inserting = i_phase_b && i_insert_valid[n];
      in_window = inserting && (at != '0);
      if (n == 0) begin
        all_held = i_insert_valid[1] ? flows_within[1] : flows_within[0];
      end else begin
        all_held = grow[0] ? flows_within[1] : flows_within[0];
      end
      behind_tail = occupied && last_slot.mark.same[n] && last_slot.is_last;

      immediate = 1'b0;
      linked    = '0;
      if (in_window) begin
        // Take the link of the entry that the insert goes before
        if (next_slot.mark.same[n]) begin
          entry.link    = next_slot.flow;
          entry.is_last = 1'b0;
        end

        // Link the entry before the insert to it when both share a bucket
        if (ahead_slot.mark.same[n]) begin
          linked = last_ahead;
        end
      end else if (inserting && all_held) begin
        // Every other flow of the class is held, so nothing lies between
        immediate = 1'b1;
      end else if (inserting && behind_tail) begin
        // Append behind a held tail, which may have been found last before the append
        immediate = 1'b1;
      end else if (inserting) begin
        // Compare with the buckets found behind the window
        previous   = walk.lister;
        decided    = 1'b0;
        first_item = 1'b1;
        if (walk.lister_valid) begin
          if (walk.lister.above[n]) begin
            immediate = 1'b1;
            decided   = 1'b1;
          end else begin
            previous   = walk.lister;
            first_item = 1'b0;
          end
        end
        if (!decided && (walk.queue_count != '0)) begin
          if (walk.queue_0.above[n]) begin
            decided = 1'b1;
            if (first_item) begin
              immediate = 1'b1;
            end else if (previous.below[n]) begin
              walk.queue_count = '0;
              walk = scan_after(walk, walk.lister);
            end
          end else begin
            previous   = walk.queue_0;
            first_item = 1'b0;
          end
        end
        if (!decided && (walk.queue_count == 2'd2)) begin
          if (walk.queue_1.above[n]) begin
            decided = 1'b1;
            if (previous.below[n]) begin
              walk.queue_count = 2'd1;
              walk = scan_after(walk, walk.queue_0);
            end
          end else begin
            previous = walk.queue_1;
          end
        end
        if (!decided) begin
          if (first_item) begin
            // A search that already ended, or starts after the insert, missed it
            if ((walk.scan == SCAN_END) || walk.start_after[n]) begin
              immediate = 1'b1;
            end
          end else if (previous.below[n] && (walk.scan == SCAN_END)) begin
            void'(last_known(
                occupied,
                last_slot.mark,
                walk.lister_valid,
                walk.lister,
                walk.queue_count,
                walk.queue_0,
                walk.queue_1,
                mark
            ));
            walk = scan_after(walk, mark);
          end
        end
      end

      // Link the held tail to an insert placed behind it in its bucket
      if (immediate && occupied && last_slot.mark.same[n]) begin
        linked = tail;
      end

      // Shift the entries behind the insert
      placed_last = immediate && !full;
      overflow    = (in_window || immediate) && full;
      grow[n]     = (in_window && !full) || placed_last;
      for (int k = 0; k < DEPTH; k++) begin
        keep[k] = in_window ? ahead[k] : (!placed_last || window[n][k].valid);
        put[k]  = in_window ? at[k] : (placed_last && ends[k]);
      end
      shifted[0] = '0;
      for (int k = 1; k < DEPTH; k++) begin
        shifted[k] = window[n][k-1];
        if (linked[k-1]) begin
          shifted[k].link    = entry.flow;
          shifted[k].is_last = 1'b0;
        end
      end
      for (int k = 0; k < DEPTH; k++) begin
        if (keep[k]) begin
          window[n+1][k] = window[n][k];
          if (linked[k]) begin
            window[n+1][k].link    = entry.flow;
            window[n+1][k].is_last = 1'b0;
          end
        end else if (put[k]) begin
          window[n+1][k] = entry;
        end else begin
          window[n+1][k] = shifted[k];
        end
      end

      // Resume the walker behind the last held entry
      if (overflow) begin
        last_slot           = window[n+1][DEPTH-1];
        walk.lister_valid   = !last_slot.is_last;
        walk.lister_flow    = last_slot.link;
        walk.lister         = last_slot.mark;
        walk.queue_count    = '0;
        walk.result_pending = 1'b0;
        walk                = scan_after(walk, last_slot.mark);
      end
    end

    // Stop the walker once every flow of the class is held
    if (flows_equal[int'(grow[0])+int'(grow[1])]) begin
      walk.lister_valid   = 1'b0;
      walk.queue_count    = '0;
      walk.result_pending = 1'b0;
      walk.scan           = SCAN_END;
    end

    // Take the walker state in phase B only
    if (i_phase_b) begin
      state.count            = count + COUNT_W'(grow[0]) + COUNT_W'(grow[1]);
      state.lister_valid     = walk.lister_valid;
      state.lister_flow      = walk.lister_flow;
      state.lister_position  = walk.lister.position;
      state.queue_count      = walk.queue_count;
      state.queue_position_0 = walk.queue_0.position;
      state.queue_first_0    = walk.queue_first_0;
      state.queue_position_1 = walk.queue_1.position;
      state.queue_first_1    = walk.queue_first_1;
      state.scan             = walk.scan;
      state.scan_start       = walk.scan_start;
      state.result_pending   = walk.result_pending;
      state.result_position  = walk.result.position;
    end
    state_nxt = state;
    placed    = window[2];
  end

  // Held entries as neighbours, two empty places on either side
  always_comb begin
    for (int j = 0; j < DEPTH + 3; j++) begin
      moved_pad[j] = '0;
    end
    for (int j = 0; j < DEPTH; j++) begin
      moved_pad[j+2] = moved[j];
    end
    next_pad  = {1'b0, append_next, 2'b00};
    after_pad = {1'b0, append_after, 2'b00};
  end

  // Entries, each written from one of its sources
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic          [ENTRY_SOURCES-1:0] select;
    window_entry_t                     source       [ENTRY_SOURCES];
    logic          [ENTRY_SOURCES-1:0] source_next;
    logic          [ENTRY_SOURCES-1:0] source_after;

    // Route the neighbours, the fetched entry and the inserts
    always_comb begin
      logic [DEPTH+2:0] near;
      near = {1'b0, placed[i].source[DEPTH-1:0], 2'b00};
      for (int d = 0; d < 4; d++) begin
        select[FROM_NEAR+d]       = placed[i].valid && near[i+d];
        source[FROM_NEAR+d]       = moved_pad[i+d];
        source_next[FROM_NEAR+d]  = next_pad[i+d];
        source_after[FROM_NEAR+d] = after_pad[i+d];
      end
      select[FROM_FETCH]       = placed[i].valid && placed[i].source[FETCHED];
      source[FROM_FETCH]       = fetched;
      source_next[FROM_FETCH]  = 1'b0;
      source_after[FROM_FETCH] = 1'b0;
      for (int n = 0; n < 2; n++) begin
        select[FROM_INSERT+n]       = placed[i].valid && placed[i].source[INSERTED+n];
        source[FROM_INSERT+n]       = inserted[n];
        source_next[FROM_INSERT+n]  = inserted_next[n];
        source_after[FROM_INSERT+n] = inserted_after[n];
      end
    end

    sqm_head_window_entry #(
        .SOURCES(ENTRY_SOURCES)
    ) u_entry (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_held            (COUNT_W'(i) < state_r.count),
        .i_fill_valid      (i_fill_valid),
        .i_fill            (i_fill),
        .i_after_fill_valid(i_after_fill_valid),
        .i_after_fill      (i_after_fill),
        .i_finish_valid    (i_finish_valid),
        .i_finish          (i_finish),
        .i_place_valid     (i_place_valid),
        .i_place           (i_place),
        .i_late_clear      (i_phase_b),
        .i_late_keep       (i_insert_valid[1] && i_insert[1].late),
        .i_late_flow       (i_insert[1].flow),
        .i_append_valid    (i_phase_b && i_append_valid),
        .i_append          (i_append),
        .o_append_next     (append_next[i]),
        .o_append_after    (append_after[i]),
        .i_select          (select),
        .i_source          (source),
        .i_source_next     (source_next),
        .i_source_after    (source_after),
        .i_link            (placed[i].link),
        .i_is_last         (placed[i].is_last),
        .o_entry           (entries_r[i]),
        .o_moved           (moved[i])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '{scan: SCAN_END, default: '0};
    end else begin
      state_r <= state_nxt;
    end
  end

  // Fetch the lister flow while the window has room
  assign o_fetch_req      = state_r.lister_valid && (state_r.count != FULL);
  assign o_fetch_flow     = state_r.lister_flow;
  assign o_fetch_position = state_r.lister_position;

  // Add the next product to the finish time of the head's next packet
  always_comb begin
    // Only the finish fields of the head are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    window_entry_t front;
    /* verilator lint_on UNUSEDSIGNAL */
    finish_t       base;
    product_t      addend;
    front  = entries_r[0];
    base   = front.finish;
    addend = i_cand_product;
    if (front.next_valid) begin
      base = front.next_finish;
      for (int n = 0; n < 2; n++) begin
        if (i_place_valid[n] && (i_place[n].flow == front.flow) &&
            (i_place[n].next_desc == front.next_desc)) begin
          base = i_place[n].finish;
        end
      end
      if (front.after_valid) begin
        addend = front.after_product;
      end
    end
    chain_sum = base + FIN_W'(addend);
  end

  always_ff @(posedge i_clk) begin
    if (i_phase_a) begin
      chain_finish_r <= chain_sum;
    end
  end

  assign o_chain_finish   = chain_finish_r;
  assign o_chain_position = position_of(chain_finish_r, i_bucket_shift, BUCKET_W);

  // Find the held entry of the candidate flow when it has no next packet, counting a fill
  // of this cycle
  always_comb begin
    o_append_hit  = 1'b0;
    o_append_base = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if ((i < int'(state_r.count)) && (entries_r[i].flow == i_cand_flow) &&
          ((entries_r[i].ready && !entries_r[i].next_valid) ||
           (!entries_r[i].ready && i_fill_valid && (i_fill.flow == i_cand_flow) &&
            !i_fill.next.valid))) begin
        o_append_hit  = 1'b1;
        o_append_base = entries_r[i].finish;
      end
    end
  end

  // Tell which held entry or insert stands at the head after this cycle
  always_comb begin
    logic ready;
    ready = 1'b0;
    for (int j = 0; j < DEPTH; j++) begin
      ready = ready || (placed[0].source[j] && moved[j].ready);
    end
    for (int n = 0; n < 2; n++) begin
      ready = ready || (placed[0].source[INSERTED+n] && i_insert[n].ready);
    end
    o_head_valid_next = placed[0].valid && ready;
    o_head_source = 4'b0001;
    if (placed[0].source[1]) begin
      o_head_source = 4'b0010;
    end
    for (int n = 0; n < 2; n++) begin
      if (placed[0].source[INSERTED+n]) begin
        o_head_source = 4'(4 << n);
      end
    end
  end

  assign o_head_valid = (state_r.count != '0) && entries_r[0].ready;
  assign o_head = entries_r[0];
  assign o_second_due = entries_r[1].due;
  assign o_count = state_r.count;

`ifndef SYNTHESIS

  // Check the window stays in schedule order
  for (genvar i = 0; i + 1 < DEPTH; i++) begin : g_order
    property p_order;
      @(posedge i_clk) disable iff (!i_rst_n) (i + 1 < int'(state_r.count)) |-> (rel(
          entries_r[i].position, i_zone
      ) <= rel(
          entries_r[i+1].position, i_zone
      ));
    endproperty
    a_order :
    assert property (p_order);
  end

  // Check a fetch lands only in a window with room
  property p_fetch_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_fetch_valid |-> (state_r.count != FULL) || i_remove;
  endproperty
  a_fetch_room :
  assert property (p_fetch_room);

  // Check each slot takes its entry from a neighbour, the fetch or an insert
  for (genvar i = 0; i < DEPTH; i++) begin : g_source
    property p_near_source;
      @(posedge i_clk) disable iff (!i_rst_n) placed[i].valid |-> $onehot(
          placed[i].source
      ) && ($onehot(
          g_entry[i].select
      ));
    endproperty
    a_near_source :
    assert property (p_near_source);
  end

  // Check a found bucket finds room in the queue
  property p_queue_room;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_phase_b && state_r.result_pending && i_first_valid && !i_restart) |->
      (state_r.queue_count != 2'd2);
  endproperty
  a_queue_room :
  assert property (p_queue_room);

`endif

endmodule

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

  typedef logic [REL_W-1:0] rel_t;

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

  window_entry_t entries_r           [DEPTH];
  window_entry_t entries_nxt         [DEPTH];
  frontier_t     state_r;
  frontier_t     state_nxt;
  finish_t       chain_sum;
  finish_t       chain_finish_r;
  scan_state_e   scan_eff;
  position_t     start_eff;
  logic          pending_eff;
  position_t     result_position_eff;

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

  // Point the scanner after a position
  function automatic frontier_t scan_after(input frontier_t state, input position_t position,
                                           input logic zone);
    frontier_t result;
    result = state;
    result.scan_start = next_position(position);
    result.scan = next_exists(position, zone) ? SCAN_PENDING : SCAN_END;
    return result;
  endfunction

  // Last position held or found so far
  function automatic logic last_known(input logic held, input position_t held_position,
                                      input logic lister_valid, input position_t lister_position,
                                      input logic [1:0] queue_count, input position_t queue_0,
                                      input position_t queue_1, output position_t position);
    logic known;
    known = held || lister_valid || (queue_count != '0);
    position = held_position;
    if (lister_valid) begin
      position = lister_position;
    end
    if (queue_count == 2'd1) begin
      position = queue_0;
    end else if (queue_count == 2'd2) begin
      position = queue_1;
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

  always_comb begin
    frontier_t     state;
    window_entry_t entries    [DEPTH];
    window_entry_t entry;
    // Only the position and bucket successor of the last entry are used.
    /* verilator lint_off UNUSEDSIGNAL */
    window_entry_t last_entry;
    /* verilator lint_on UNUSEDSIGNAL */
    position_t     position;
    rel_t          target;
    rel_t          previous;
    logic          immediate;
    logic          decided;
    logic          overflow;
    logic          known;
    logic          all_held;
    logic          first_item;
    int unsigned   remaining;
    int unsigned   slot;

    state      = state_r;
    entries    = entries_r;
    entry      = '0;
    last_entry = '0;
    position   = '0;
    target     = '0;
    previous   = '0;
    immediate  = 1'b0;
    decided    = 1'b0;
    overflow   = 1'b0;
    slot       = 0;
    known      = 1'b0;
    all_held   = 1'b0;
    first_item = 1'b0;
    remaining  = 0;

    // Fill descriptor data of fetched entries
    for (int i = 0; i < DEPTH; i++) begin
      if (i_fill_valid && (i < int'(state.count)) && !entries[i].ready &&
          (entries[i].flow == i_fill.flow)) begin
        entries[i].ready         = 1'b1;
        entries[i].handle        = i_fill.head.handle;
        entries[i].length        = i_fill.head.length;
        entries[i].due           = i_fill.head.due;
        entries[i].next_valid    = i_fill.next.valid;
        entries[i].next_desc     = i_fill.next.next;
        entries[i].next_product  = i_fill.next.product;
        entries[i].next_finished = 1'b0;
        entries[i].next_placed   = 1'b0;
        entries[i].after_valid   = 1'b0;
      end

      // Take the packet after the next one
      if (i_after_fill_valid && (i < int'(state.count)) && entries[i].next_valid &&
          !entries[i].after_valid && (entries[i].flow == i_after_fill.flow) &&
          (entries[i].next_desc == i_after_fill.next_desc)) begin
        entries[i].after_valid   = i_after_fill.after.valid;
        entries[i].after_desc    = i_after_fill.after.next;
        entries[i].after_product = i_after_fill.after.product;
      end

      // Take the finish time and position of the next packet
      if (i_finish_valid && (i < int'(state.count)) && entries[i].next_valid &&
          (entries[i].flow == i_finish.flow) && (entries[i].next_desc == i_finish.next_desc)) begin
        entries[i].next_finished = 1'b1;
        entries[i].next_finish   = i_finish.finish;
      end
      for (int n = 0; n < 2; n++) begin
        if (i_place_valid[n] && (i < int'(state.count)) && entries[i].next_valid &&
            (entries[i].flow == i_place[n].flow) &&
            (entries[i].next_desc == i_place[n].next_desc)) begin
          entries[i].next_finished = 1'b1;
          entries[i].next_finish   = i_place[n].finish;
          entries[i].next_placed   = 1'b1;
          entries[i].next_position = i_place[n].position;
        end
      end
    end

    if (i_phase_a) begin
      state.scan            = scan_eff;
      state.scan_start      = start_eff;
      state.result_pending  = pending_eff;
      state.result_position = result_position_eff;
      if (o_search_req && i_search_grant) begin
        state.scan = SCAN_FLIGHT;
      end
    end

    if (i_phase_b) begin
      // Remove the head
      if (i_remove && (state.count != '0)) begin
        for (int i = 0; i < DEPTH - 1; i++) begin
          entries[i] = entries[i+1];
        end
        state.count = state.count - 1'b1;
      end

      // Restart an emptied class
      if (i_restart) begin
        state.count          = '0;
        state.lister_valid   = 1'b0;
        state.queue_count    = '0;
        state.scan           = SCAN_END;
        state.result_pending = 1'b0;
      end

      // Append the fetched entry and advance the lister
      if (i_fetch_valid && !i_restart) begin
        entry                      = '0;
        entry.flow                 = i_fetch.flow;
        entry.position             = i_fetch.position;
        entry.finish               = i_fetch.finish;
        entry.head_desc            = i_fetch.head_desc;
        entry.link                 = i_fetch.link;
        entry.is_last              = i_fetch.is_last;
        entries[int'(state.count)] = entry;
        state.count                = state.count + 1'b1;
        state.lister_valid         = !i_fetch.is_last;
        state.lister_flow          = i_fetch.link;
      end

      // Move a found bucket into the lister or the queue
      if (state.result_pending && i_first_valid && !i_restart) begin
        if (state.queue_count == '0) begin
          state.queue_position_0 = state.result_position;
          state.queue_first_0    = i_first_flow;
        end else begin
          state.queue_position_1 = state.result_position;
          state.queue_first_1    = i_first_flow;
        end
        state.queue_count    = state.queue_count + 1'b1;
        state.result_pending = 1'b0;
      end
      if (!state.lister_valid && (state.queue_count != '0)) begin
        state.lister_valid     = 1'b1;
        state.lister_flow      = state.queue_first_0;
        state.lister_position  = state.queue_position_0;
        state.queue_position_0 = state.queue_position_1;
        state.queue_first_0    = state.queue_first_1;
        state.queue_count      = state.queue_count - 1'b1;
      end

      // Reissue a search in flight after a zone flip, because its zone order changed
      if (i_zone_flip && !i_restart) begin
        last_entry = entries[(state.count=='0)?0 : int'(state.count)-1];
        known = last_known(
          state.count != '0,
          last_entry.position,
          state.lister_valid,
          state.lister_position,
          state.queue_count,
          state.queue_position_0,
          state.queue_position_1,
          position
        );
        // Either half of the last bucket counts, because a search from the
        // upper half of the other zone's last bucket ends without a wrap.
        if (state.scan == SCAN_FLIGHT) begin
          state.scan = SCAN_PENDING;
        end else if (known && (state.scan == SCAN_END) &&
                     (position.bucket[BUCKET_W-1:0] == LAST_BUCKET)) begin
          state = scan_after(state, position, i_zone_after);
        end
      end

      // Place the inserts in their order
      for (int n = 0; n < 2; n++) begin
        if (i_insert_valid[n]) begin
          entry         = i_insert[n];
          entry.is_last = 1'b1;
          target        = rel(entry.position, i_zone_after);
          slot          = 0;
          // A restamp of the last slot's pushout follows the flow stamped in that slot
          for (int i = 0; i < DEPTH; i++) begin
            if ((i < int'(state.count)) && ((rel(
                    entries[i].position, i_zone_after
                ) < target) || ((rel(
                    entries[i].position, i_zone_after
                ) == target) && !((n == 0) && entries[i].late)))) begin
              slot = i + 1;
            end
          end
          last_entry = entries[(state.count=='0)?0 : int'(state.count)-1];
          immediate  = 1'b0;
          overflow   = 1'b0;
          remaining  = (n == 0 && i_insert_valid[1]) ? 2 : 1;
          all_held   = (32'(i_flows) <= 32'(state.count) + remaining);

          if (slot < int'(state.count)) begin
            // Insert inside the window
            if ((slot > 0) && (entries[slot-1].position == entry.position)) begin
              entries[slot-1].link    = entry.flow;
              entries[slot-1].is_last = 1'b0;
            end
            if (entries[slot].position == entry.position) begin
              entry.link    = entries[slot].flow;
              entry.is_last = 1'b0;
            end
            overflow = (state.count == FULL);
            for (int i = DEPTH - 1; i > 0; i--) begin
              if (i > int'(slot)) begin
                entries[i] = entries[i-1];
              end
            end
            entries[slot] = entry;
            if (!overflow) begin
              state.count = state.count + 1'b1;
            end
          end else if (all_held) begin
            // Every other flow of the class is held, so nothing lies between
            immediate = 1'b1;
          end else if ((state.count != '0) && (last_entry.position == entry.position) &&
                       last_entry.is_last) begin
            // Append behind a held tail, which may have been found last before the append
            immediate = 1'b1;
          end else begin
            // Compare with the buckets found behind the window
            previous   = rel(last_entry.position, i_zone_after);
            decided    = 1'b0;
            first_item = 1'b1;
            if (state.lister_valid) begin
              if (rel(state.lister_position, i_zone_after) > target) begin
                immediate = 1'b1;
                decided   = 1'b1;
              end else begin
                previous   = rel(state.lister_position, i_zone_after);
                first_item = 1'b0;
              end
            end
            if (!decided && (state.queue_count != '0)) begin
              if (rel(state.queue_position_0, i_zone_after) > target) begin
                decided = 1'b1;
                if (first_item) begin
                  immediate = 1'b1;
                end else if (previous < target) begin
                  state.queue_count = '0;
                  state = scan_after(state, state.lister_position, i_zone_after);
                end
              end else begin
                previous   = rel(state.queue_position_0, i_zone_after);
                first_item = 1'b0;
              end
            end
            if (!decided && (state.queue_count == 2'd2)) begin
              if (rel(state.queue_position_1, i_zone_after) > target) begin
                decided = 1'b1;
                if (previous < target) begin
                  state.queue_count = 2'd1;
                  state = scan_after(state, state.queue_position_0, i_zone_after);
                end
              end else begin
                previous = rel(state.queue_position_1, i_zone_after);
              end
            end
            if (!decided) begin
              if (first_item) begin
                // A search that already ended, or starts after the insert, missed it
                if ((state.scan == SCAN_END) || (rel(
                        state.scan_start, i_zone_after
                    ) > target)) begin
                  immediate = 1'b1;
                end
              end else if ((previous < target) && (state.scan == SCAN_END)) begin
                void'(last_known(
                    state.count != '0,
                    last_entry.position,
                    state.lister_valid,
                    state.lister_position,
                    state.queue_count,
                    state.queue_position_0,
                    state.queue_position_1,
                    position
                ));
                state = scan_after(state, position, i_zone_after);
              end
            end
          end

          if (immediate) begin
            if ((state.count != '0) && (last_entry.position == entry.position)) begin
              entries[int'(state.count)-1].link    = entry.flow;
              entries[int'(state.count)-1].is_last = 1'b0;
            end
            if (state.count != FULL) begin
              entries[int'(state.count)] = entry;
              state.count                = state.count + 1'b1;
            end else begin
              overflow = 1'b1;
            end
          end

          // Resume the walker behind the last held entry
          if (overflow) begin
            last_entry            = entries[DEPTH-1];
            state.lister_valid    = !last_entry.is_last;
            state.lister_flow     = last_entry.link;
            state.lister_position = last_entry.position;
            state.queue_count     = '0;
            state.result_pending  = 1'b0;
            state                 = scan_after(state, last_entry.position, i_zone_after);
          end
        end
      end

      // Keep the order mark of a pushout's restamp for one slot
      for (int i = 0; i < DEPTH; i++) begin
        if (!(i_insert_valid[1] && i_insert[1].late && (entries[i].flow == i_insert[1].flow))) begin
          entries[i].late = 1'b0;
        end
      end

      // Stop the walker once every flow of the class is held
      if (32'(i_flows) == 32'(state.count)) begin
        state.lister_valid   = 1'b0;
        state.queue_count    = '0;
        state.result_pending = 1'b0;
        state.scan           = SCAN_END;
      end

      // Record packets appended to held flows
      if (i_append_valid) begin
        for (int i = 0; i < DEPTH; i++) begin
          if ((i < int'(state.count)) && entries[i].ready && (entries[i].flow == i_append.flow)) begin
            if (!entries[i].next_valid) begin
              entries[i].next_valid    = 1'b1;
              entries[i].next_desc     = i_append.desc;
              entries[i].next_product  = i_append.product;
              entries[i].next_finished = 1'b0;
              entries[i].next_placed   = 1'b0;
            end else if (!entries[i].after_valid) begin
              entries[i].after_valid   = 1'b1;
              entries[i].after_desc    = i_append.desc;
              entries[i].after_product = i_append.product;
            end
          end
        end
      end
    end

    // Clear unused entries so that stale flows never match
    for (int i = 0; i < DEPTH; i++) begin
      if (i >= int'(state.count)) begin
        entries[i] = '0;
      end
    end

    state_nxt   = state;
    entries_nxt = entries;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '{scan: SCAN_END, default: '0};
      for (int i = 0; i < DEPTH; i++) begin
        entries_r[i] <= '0;
      end
    end else begin
      state_r   <= state_nxt;
      entries_r <= entries_nxt;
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

  assign o_head_valid      = (state_r.count != '0) && entries_r[0].ready;
  assign o_head_valid_next = (state_nxt.count != '0) && entries_nxt[0].ready;
  assign o_second_due      = entries_r[1].due;

  // Tell which held entry or insert stands at the head after this cycle
  always_comb begin
    o_head_source = 4'b0001;
    if ((entries_nxt[0].flow == entries_r[1].flow) &&
        (entries_nxt[0].head_desc == entries_r[1].head_desc)) begin
      o_head_source = 4'b0010;
    end
    for (int n = 0; n < 2; n++) begin
      if (i_insert_valid[n] && (entries_nxt[0].flow == i_insert[n].flow) &&
          (entries_nxt[0].head_desc == i_insert[n].head_desc)) begin
        o_head_source = 4'(4 << n);
      end
    end
  end
  assign o_head  = entries_r[0];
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

`endif

endmodule

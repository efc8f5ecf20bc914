// Placement of one insert into a head window

module sqm_head_window_insert
  import sqm_pkg::*;
  import sqm_departure_pkg::*;
#(
    parameter  int unsigned DEPTH   = 8,
    parameter  int unsigned INDEX   = 0,
    localparam int unsigned SOURCES = DEPTH + 3
) (
    // Insert of this index as a window slot, already marked
    input window_slot_t i_entry,
    input logic         i_inserting,

    // Every other flow of the class is held when the window has room for one more, or for two
    // more when the other insert of the cycle also joins
    input logic       i_other_joins,
    input logic [1:0] i_flows_within,

    // Window and walker before the insert
    input window_slot_t               i_window[DEPTH],
    input logic         [SOURCES-1:0] i_source[DEPTH],
    input walk_t                      i_walk,

    // Window and walker after the insert
    output window_slot_t               o_window[DEPTH],
    output logic         [SOURCES-1:0] o_source[DEPTH],
    output walk_t                      o_walk,
    output logic                       o_grow
);

  localparam int unsigned INSERTED = DEPTH + 1;
  localparam logic [SOURCES-1:0] ENTRY_SOURCE = SOURCES'(1) << (INSERTED + INDEX);

  always_comb begin
    walk_t                      walk;
    window_slot_t               entry;
    window_slot_t               shifted       [DEPTH];
    logic         [SOURCES-1:0] shifted_source[DEPTH];
    // Only the marks, flows and links of these slots are used.
    /* verilator lint_off UNUSEDSIGNAL */
    window_slot_t               last_slot;
    window_slot_t               next_slot;
    window_slot_t               ahead_slot;
    mark_t                      previous;
    /* verilator lint_on UNUSEDSIGNAL */
    mark_t                      mark;
    logic                       occupied;
    logic                       full;
    logic                       in_window;
    logic                       all_held;
    logic                       behind_tail;
    logic                       immediate;
    logic                       decided;
    logic                       first_item;
    logic                       placed_last;
    logic                       overflow;
    logic         [  DEPTH-1:0] valid;
    logic         [  DEPTH-1:0] sorted;
    logic         [  DEPTH-1:0] last_ahead;
    logic         [  DEPTH-1:0] ahead;
    logic         [  DEPTH-1:0] at;
    logic         [  DEPTH-1:0] tail;
    logic         [  DEPTH-1:0] ends;
    logic         [  DEPTH-1:0] linked;
    logic         [  DEPTH-1:0] keep;
    logic         [  DEPTH-1:0] put;

    walk       = i_walk;
    entry      = i_entry;
    previous   = '0;
    mark       = '0;
    decided    = 1'b0;
    first_item = 1'b0;

    // Find the slot behind every entry that goes before the insert. A restamp of the last
    // slot's pushout follows the flow stamped in that slot.
    for (int k = 0; k < DEPTH; k++) begin
      valid[k] = i_window[k].valid;
      sorted[k] = i_window[k].valid && (i_window[k].mark.below[INDEX] ||
          (!i_window[k].mark.above[INDEX] && !((INDEX == 0) && i_window[k].late)));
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
        last_slot = i_window[k];
      end
      if (at[k]) begin
        next_slot = i_window[k];
      end
      if (last_ahead[k]) begin
        ahead_slot = i_window[k];
      end
    end
    in_window   = i_inserting && (at != '0);
    all_held    = i_other_joins ? i_flows_within[1] : i_flows_within[0];
    behind_tail = occupied && last_slot.mark.same[INDEX] && last_slot.is_last;

    immediate = 1'b0;
    linked    = '0;
    if (in_window) begin
      // Take the link of the entry that the insert goes before
      if (next_slot.mark.same[INDEX]) begin
        entry.link    = next_slot.flow;
        entry.is_last = 1'b0;
      end

      // Link the entry before the insert to it when both share a bucket
      if (ahead_slot.mark.same[INDEX]) begin
        linked = last_ahead;
      end
    end else if (i_inserting && all_held) begin
      // Every other flow of the class is held, so nothing lies between
      immediate = 1'b1;
    end else if (i_inserting && behind_tail) begin
      // Append behind a held tail, which may have been found last before the append
      immediate = 1'b1;
    end else if (i_inserting) begin
      // Compare with the buckets found behind the window
      previous   = walk.lister;
      decided    = 1'b0;
      first_item = 1'b1;
      if (walk.lister_valid) begin
        if (walk.lister.above[INDEX]) begin
          immediate = 1'b1;
          decided   = 1'b1;
        end else if ((INDEX == 0) && walk.lister_late && walk.lister.same[INDEX]) begin
          // The stamp goes before the late restamp that the walker lists next
          immediate     = 1'b1;
          decided       = 1'b1;
          entry.link    = walk.lister_flow;
          entry.is_last = 1'b0;
        end else begin
          previous   = walk.lister;
          first_item = 1'b0;
        end
      end
      if (!decided && (walk.queue_count != '0)) begin
        if (walk.queue_0.above[INDEX]) begin
          decided = 1'b1;
          if (first_item) begin
            immediate = 1'b1;
          end else if (previous.below[INDEX] && !entry.late) begin
            // Queue the insert ahead of the found buckets. Search again from the first of them
            // when the second one has no room or a search for it is in flight.
            if ((walk.queue_count == 2'd2) || (walk.scan == SCAN_FLIGHT)) begin
              walk = scan_after(walk, walk.queue_0);
            end
            walk = queue_found(walk, 1'b0, entry.mark, entry.flow);
          end else if (previous.below[INDEX]) begin
            walk.queue_count = '0;
            walk = scan_after(walk, walk.lister);
          end
        end else begin
          previous   = walk.queue_0;
          first_item = 1'b0;
        end
      end
      if (!decided && (walk.queue_count == 2'd2)) begin
        if (walk.queue_1.above[INDEX]) begin
          decided = 1'b1;
          if (previous.below[INDEX]) begin
            if (entry.late) begin
              walk.queue_count = 2'd1;
              walk = scan_after(walk, walk.queue_0);
            end else begin
              // Queue the insert in place of the second found bucket and search on from it
              walk = queue_found(walk, 1'b1, entry.mark, entry.flow);
              walk = scan_after(walk, entry.mark);
            end
          end
        end else begin
          previous = walk.queue_1;
        end
      end
      if (!decided && !first_item && previous.below[INDEX] && (walk.scan == SCAN_END)) begin
        if ((walk.queue_count != 2'd2) && !entry.late) begin
          // Queue the insert as the next list, because the ended search found none before it
          walk = queue_found(walk, walk.queue_count[0], entry.mark, entry.flow);
        end else begin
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
    if (immediate && occupied && last_slot.mark.same[INDEX]) begin
      linked = tail;
    end

    // Shift the entries behind the insert
    placed_last = immediate && !full;
    overflow    = (in_window || immediate) && full;
    o_grow      = (in_window && !full) || placed_last;
    for (int k = 0; k < DEPTH; k++) begin
      keep[k] = in_window ? ahead[k] : (!placed_last || i_window[k].valid);
      put[k]  = in_window ? at[k] : (placed_last && ends[k]);
    end
    shifted[0]        = '0;
    shifted_source[0] = '0;
    for (int k = 1; k < DEPTH; k++) begin
      shifted[k]        = i_window[k-1];
      shifted_source[k] = i_source[k-1];
      if (linked[k-1]) begin
        shifted[k].link    = entry.flow;
        shifted[k].is_last = 1'b0;
      end
    end
    for (int k = 0; k < DEPTH; k++) begin
      if (keep[k]) begin
        o_window[k] = i_window[k];
        o_source[k] = i_source[k];
        if (linked[k]) begin
          o_window[k].link    = entry.flow;
          o_window[k].is_last = 1'b0;
        end
      end else if (put[k]) begin
        o_window[k] = entry;
        o_source[k] = ENTRY_SOURCE;
      end else begin
        o_window[k] = shifted[k];
        o_source[k] = shifted_source[k];
      end
    end

    // Resume the walker behind the last held entry
    if (overflow) begin
      last_slot           = o_window[DEPTH-1];
      walk.lister_valid   = !last_slot.is_last;
      walk.lister_flow    = last_slot.link;
      walk.lister         = last_slot.mark;
      walk.queue_count    = '0;
      walk.result_pending = 1'b0;
      walk                = scan_after(walk, last_slot.mark);
    end

    o_walk = walk;
  end

endmodule

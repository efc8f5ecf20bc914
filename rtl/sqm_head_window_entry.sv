// Head window entry

module sqm_head_window_entry
  import sqm_pkg::*;
  import sqm_departure_pkg::*;
#(
    parameter int unsigned SOURCES = 7
) (
    input logic i_clk,
    input logic i_rst_n,

    // Descriptor data and finish times, taken while the entry is held
    input logic          i_held,
    input logic          i_fill_valid,
    input fill_t         i_fill,
    input logic          i_after_fill_valid,
    input after_fill_t   i_after_fill,
    input logic          i_place_valid     [3],
    input chain_t        i_place           [3],
    input logic          i_product_valid   [3],
    input product_fill_t i_product         [3],

    // New weight of a flow
    input logic     i_weight_valid,
    input flow_id_t i_weight_flow,
    input weight_t  i_weight,

    // Late mark and appended packet of this entry wherever it moves
    input  logic     i_late_clear,
    input  logic     i_late_keep,
    input  flow_id_t i_late_flow,
    input  logic     i_append_valid,
    input  append_t  i_append,
    output logic     o_append_next,
    output logic     o_append_after,

    // Next value from one of its sources
    input logic          [SOURCES-1:0] i_select,
    input window_entry_t               i_source      [SOURCES],
    input logic          [SOURCES-1:0] i_source_next,
    input logic          [SOURCES-1:0] i_source_after,
    input flow_id_t                    i_link,
    input logic                        i_is_last,

    output window_entry_t o_entry,
    output window_entry_t o_moved
);

  window_entry_t entry_r;
  window_entry_t entry_nxt;
  window_entry_t refreshed;

  // Take descriptor data, finish times and products for the held entry
  always_comb begin
    logic filled;
    logic after_match;
    logic place_match;

    refreshed = entry_r;
    filled = i_fill_valid && i_held && !entry_r.ready && (entry_r.flow == i_fill.flow);
    if (filled) begin
      refreshed.ready       = 1'b1;
      refreshed.handle      = i_fill.head.handle;
      refreshed.length      = i_fill.head.length;
      refreshed.due         = i_fill.head.due;
      refreshed.weight      = i_fill.weight;
      refreshed.next_valid  = i_fill.next.valid;
      refreshed.next_desc   = i_fill.next.next;
      refreshed.next_length = i_fill.next.length;
      refreshed.next_placed = 1'b0;
      refreshed.after_valid = 1'b0;
    end

    // Take the packet after the next one, matched against the next packet as the fill leaves it
    after_match = filled ? (i_fill.next.valid && (i_fill.next.next == i_after_fill.next_desc)) :
        (entry_r.next_valid && !entry_r.after_valid &&
         (entry_r.next_desc == i_after_fill.next_desc));
    if (i_after_fill_valid && i_held && (entry_r.flow == i_after_fill.flow) && after_match) begin
      refreshed.after_valid  = i_after_fill.after.valid;
      refreshed.after_desc   = i_after_fill.after.next;
      refreshed.after_length = i_after_fill.after.length;
      refreshed.after_ready  = 1'b0;
    end

    // Take the finish time and position of the next packet, the refresh last
    for (int n = 0; n < 3; n++) begin
      place_match = filled ? (i_fill.next.valid && (i_fill.next.next == i_place[n].next_desc)) :
          (entry_r.next_valid && (entry_r.next_desc == i_place[n].next_desc));
      if (i_place_valid[n] && i_held && (entry_r.flow == i_place[n].flow) && place_match) begin
        refreshed.next_finish   = i_place[n].finish;
        refreshed.next_placed   = 1'b1;
        refreshed.next_position = i_place[n].position;
      end
    end

    // Take the product of the packet after the next one
    for (int n = 0; n < 3; n++) begin
      if (i_product_valid[n] && i_held && entry_r.after_valid &&
          (entry_r.flow == i_product[n].flow) && (entry_r.after_desc == i_product[n].after_desc)) begin
        refreshed.after_ready   = 1'b1;
        refreshed.after_product = i_product[n].product;
      end
    end

    // Mark the entry of a flow whose weight changes, for the refresh of its products
    refreshed.marked = entry_r.marked && !i_weight_valid;
    if (i_weight_valid && i_held && (entry_r.flow == i_weight_flow)) begin
      refreshed.weight = i_weight;
      refreshed.marked = 1'b1;
    end
  end

  // Keep the late mark only on the restamp of a pushout that insert 1 carries
  always_comb begin
    o_moved = refreshed;
    if (i_late_clear && !(i_late_keep && (entry_r.flow == i_late_flow))) begin
      o_moved.late = 1'b0;
    end
  end

  // Record an appended packet as the next one or the one after it
  always_comb begin
    logic append_hit;
    append_hit     = i_append_valid && refreshed.ready && (entry_r.flow == i_append.flow);
    o_append_next  = append_hit && !refreshed.next_valid;
    o_append_after = append_hit && refreshed.next_valid && !refreshed.after_valid;
  end

  // Select the next value, then its bucket link and appended packet
  always_comb begin
    logic append_next;
    logic append_after;
    entry_nxt    = '0;
    append_next  = 1'b0;
    append_after = 1'b0;
    for (int s = 0; s < SOURCES; s++) begin
      if (i_select[s]) begin
        entry_nxt    = entry_nxt | i_source[s];
        append_next  = append_next | i_source_next[s];
        append_after = append_after | i_source_after[s];
      end
    end
    if (i_select != '0) begin
      entry_nxt.link    = i_link;
      entry_nxt.is_last = i_is_last;
    end
    if (append_next) begin
      entry_nxt.next_valid  = 1'b1;
      entry_nxt.next_desc   = i_append.desc;
      entry_nxt.next_length = i_append.length;
      entry_nxt.next_placed = 1'b0;
    end
    if (append_after) begin
      entry_nxt.after_valid   = 1'b1;
      entry_nxt.after_desc    = i_append.desc;
      entry_nxt.after_length  = i_append.length;
      entry_nxt.after_ready   = 1'b1;
      entry_nxt.after_product = i_append.product;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_r <= '0;
    end else begin
      entry_r <= entry_nxt;
    end
  end

  assign o_entry = entry_r;

`ifndef SYNTHESIS

  // Check the next value has one source at most
  property p_one_source;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        i_select
    );
  endproperty
  a_one_source :
  assert property (p_one_source);

`endif

endmodule

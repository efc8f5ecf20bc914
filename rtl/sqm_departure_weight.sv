// Weights of queued descriptors and weight writes

module sqm_departure_weight
  import sqm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_phase_a,
    input logic i_phase_b,

    // Accepted flow-table write
    input logic     i_weight_valid,
    input flow_id_t i_weight_flow,
    input weight_t  i_weight,

    // Lookup of each transfer, its data a cycle later
    input logic     i_lookup_valid,
    input flow_id_t i_lookup_flow,
    input weight_t  i_lookup_weight,

    // Candidate of the slot
    input  logic     i_take,
    input  flow_id_t i_cand_flow,
    output weight_t  o_cand_weight,
    output weight_t  o_cand_product_weight,

    // Weight write held while entries and fetches take it
    output logic     o_update_valid,
    output flow_id_t o_update_flow,
    output weight_t  o_update_weight
);

  localparam int unsigned UPDATE_SLOTS = 8;
  localparam int unsigned UPDATE_SLOTS_W = $clog2(UPDATE_SLOTS + 1);
  localparam int unsigned QUEUE_DEPTH = 16;

  // Weight looked up for a queued descriptor
  typedef struct packed {
    flow_id_t flow;
    weight_t weight;
  } queued_t;

  logic                          update_valid_r;
  flow_id_t                      update_flow_r;
  weight_t                       update_weight_r;
  logic     [UPDATE_SLOTS_W-1:0] update_slots_r;
  logic                          lookup_r;
  flow_id_t                      lookup_flow_r;
  queued_t                       entry;
  queued_t                       head;
  logic                          empty;

  // Hold a weight write for eight slots, well inside the sixteen cycles allowed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_valid_r <= 1'b0;
      update_slots_r <= '0;
    end else if (i_weight_valid) begin
      update_valid_r <= 1'b1;
      update_slots_r <= UPDATE_SLOTS_W'(UPDATE_SLOTS);
    end else if (i_phase_b && update_valid_r) begin
      update_slots_r <= update_slots_r - 1'b1;
      update_valid_r <= (update_slots_r != UPDATE_SLOTS_W'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_weight_valid) begin
      update_flow_r   <= i_weight_flow;
      update_weight_r <= i_weight;
    end
  end

  assign o_update_valid  = update_valid_r;
  assign o_update_flow   = update_flow_r;
  assign o_update_weight = update_weight_r;

  // Queue the looked-up weight of each descriptor of a known flow
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_r <= 1'b0;
    end else begin
      lookup_r <= i_lookup_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lookup_valid) begin
      lookup_flow_r <= i_lookup_flow;
    end
  end

  assign entry = '{flow : lookup_flow_r, weight: i_lookup_weight};

  sqm_fifo #(
      .WIDTH($bits(queued_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (lookup_r),
      .i_push_data(entry),
      .i_pop      (i_take),
      .o_pop_data (head),
      .o_empty    (empty),
      // The admission queue bounds this one.
      /* verilator lint_off PINCONNECTEMPTY */
      .o_full     (),
      .o_count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Give the candidate its looked-up weight and the current one
  always_ff @(posedge i_clk) begin
    if (i_phase_a) begin
      o_cand_product_weight <= head.weight;
      o_cand_weight <= (update_valid_r && (update_flow_r == i_cand_flow)) ? update_weight_r :
          head.weight;
    end
  end

`ifndef SYNTHESIS

  // Check the queue lines up with the candidates
  property p_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) i_take |-> (!empty && (head.flow == i_cand_flow));
  endproperty
  a_aligned :
  assert property (p_aligned);

`endif

endmodule

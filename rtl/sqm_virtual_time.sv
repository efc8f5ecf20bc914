// Class virtual time and finish stamps

module sqm_virtual_time
  import sqm_pkg::*;
  import sqm_departure_pkg::*;
#(
    parameter  int unsigned NUM_CLASSES      = 8,
    parameter  int unsigned BUCKETS_PER_ZONE = 4096,
    localparam int unsigned BUCKET_W         = $clog2(BUCKETS_PER_ZONE)
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input logic   i_phase_b,
    input shift_t i_bucket_shift[NUM_CLASSES],

    // Step-1 departure
    input logic      i_step1_valid,
    input class_id_t i_step1_class,
    input finish_t   i_step1_finish,
    input logic      i_step1_empty,

    // Stamp of a newly backlogged flow after step 1
    input  class_id_t i_stamp_class,
    input  finish_t   i_stamp_prev_finish,
    input  epoch_t    i_stamp_prev_epoch,
    input  logic      i_stamp_prev_valid,
    input  product_t  i_stamp_product,
    output finish_t   o_stamp_finish,
    output position_t o_stamp_position,

    // Step-3 pushout
    input logic      i_step3_valid,
    input class_id_t i_step3_class,
    input finish_t   i_step3_finish,
    input logic      i_step3_empty,

    // Epoch of the removed class before a restart
    input  class_id_t i_removed_class,
    output epoch_t    o_removed_epoch,

    output logic    o_zone      [NUM_CLASSES],
    output logic    o_zone_after[NUM_CLASSES],
    output logic    o_zone_flip [NUM_CLASSES],
    output finish_t o_virtual   [NUM_CLASSES]
);

  localparam int unsigned SHIFT_SPAN_W = FIN_W + 1;

  finish_t virtual_r  [NUM_CLASSES];
  logic    zone_r     [NUM_CLASSES];
  epoch_t  epoch_r    [NUM_CLASSES];
  finish_t virtual_mid[NUM_CLASSES];
  logic    zone_mid   [NUM_CLASSES];
  epoch_t  epoch_mid  [NUM_CLASSES];
  finish_t virtual_nxt[NUM_CLASSES];
  logic    zone_nxt   [NUM_CLASSES];
  epoch_t  epoch_nxt  [NUM_CLASSES];

  function automatic shift_t shift_of(input class_id_t class_id);
    shift_t shift;
    shift = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (class_id == class_id_t'(c)) begin
        shift = i_bucket_shift[c];
      end
    end
    return shift;
  endfunction

  // Apply step 1, then step 3
  // Step 1 and step 3 never remove in one slot, but they stay in two blocks:
  // the pushout of step 3 depends on the stamp of step 2, which reads the
  // state after step 1, and one block would form a combinational loop.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      virtual_mid[c] = virtual_r[c];
      zone_mid[c]    = zone_r[c];
      epoch_mid[c]   = epoch_r[c];
      if (i_step1_valid && (i_step1_class == class_id_t'(c))) begin
        virtual_mid[c] = i_step1_finish;
        zone_mid[c]    = position_of(i_step1_finish, i_bucket_shift[c], BUCKET_W).zone;
        if (i_step1_empty) begin
          virtual_mid[c] = '0;
          zone_mid[c]    = 1'b0;
          epoch_mid[c]   = epoch_r[c] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      virtual_nxt[c] = virtual_mid[c];
      zone_nxt[c]    = zone_mid[c];
      epoch_nxt[c]   = epoch_mid[c];
      if (i_step3_valid && (i_step3_class == class_id_t'(c))) begin
        virtual_nxt[c] = i_step3_finish;
        zone_nxt[c]    = position_of(i_step3_finish, i_bucket_shift[c], BUCKET_W).zone;
        if (i_step3_empty) begin
          virtual_nxt[c] = '0;
          zone_nxt[c]    = 1'b0;
          epoch_nxt[c]   = epoch_mid[c] + 1'b1;
        end
      end
      o_zone_after[c] = zone_nxt[c];
      o_zone_flip[c]  = (zone_nxt[c] != zone_r[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        virtual_r[c] <= '0;
        zone_r[c]    <= 1'b0;
        epoch_r[c]   <= '0;
      end
    end else if (i_phase_b) begin
      virtual_r <= virtual_nxt;
      zone_r    <= zone_nxt;
      epoch_r   <= epoch_nxt;
    end
  end

  // Stamp a newly backlogged flow from the state left by step 1
  always_comb begin
    finish_t virtual_time;
    epoch_t  epoch;
    finish_t distance;
    finish_t base;
    shift_t  shift;
    virtual_time = '0;
    epoch        = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (i_stamp_class == class_id_t'(c)) begin
        virtual_time = virtual_mid[c];
        epoch        = epoch_mid[c];
      end
    end
    shift    = shift_of(i_stamp_class);
    distance = i_stamp_prev_finish - virtual_time;
    base     = virtual_time;
    if (i_stamp_prev_valid && (i_stamp_prev_epoch == epoch) &&
        ({1'b0, distance} < (SHIFT_SPAN_W'(1) << shift))) begin
      base = i_stamp_prev_finish;
    end
    o_stamp_finish   = base + FIN_W'(i_stamp_product);
    o_stamp_position = position_of(o_stamp_finish, shift, BUCKET_W);
  end

  // Epoch before a restart, for the previous-finish record
  always_comb begin
    o_removed_epoch = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (i_removed_class == class_id_t'(c)) begin
        o_removed_epoch = epoch_r[c];
      end
    end
  end

  assign o_zone    = zone_r;
  assign o_virtual = virtual_r;

`ifndef SYNTHESIS

  // Check one removal per slot
  property p_one_removal;
    @(posedge i_clk) disable iff (!i_rst_n) i_phase_b |-> !(i_step1_valid && i_step3_valid);
  endproperty
  a_one_removal :
  assert property (p_one_removal);

`endif

endmodule

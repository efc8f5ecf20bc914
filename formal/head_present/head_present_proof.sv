// Class head presence proof harness

module head_present_proof
  import sqm_pkg::*;
#(
    parameter  int unsigned NUM_FLOWS         = 16,
    parameter  int unsigned NUM_CELLS         = 16,
    parameter  int unsigned NUM_DELAY_CLASSES = 1,
    parameter  int unsigned BUCKETS_PER_ZONE  = 32,
    parameter  int unsigned RESET_CYCLES      = 3,
    parameter  int unsigned CONFIG_FLOWS      = 2,
    localparam int unsigned NUM_CLASSES       = 2 * NUM_DELAY_CLASSES
) (
    input logic clk,
    input logic rst_n,

    input logic     enq_valid,
    input flow_id_t enq_flow,
    input length_t  enq_length,
    input handle_t  enq_handle,
    input logic     tx_ready,
    input logic     disc_ready,

    input handle_t                            watch_older,
    input handle_t                            watch_younger,
    input logic    [                 OCC_W:0] threshold_cfg,
    input logic    [CONFIG_FLOWS*CLASS_W-1:0] class_cfg
);

  // Block with the conservation environment
  conservation_proof #(
      .NUM_FLOWS        (NUM_FLOWS),
      .NUM_CELLS        (NUM_CELLS),
      .NUM_DELAY_CLASSES(NUM_DELAY_CLASSES),
      .BUCKETS_PER_ZONE (BUCKETS_PER_ZONE),
      .RESET_CYCLES     (RESET_CYCLES),
      .CONFIG_FLOWS     (CONFIG_FLOWS)
  ) u_proof (
      .clk          (clk),
      .rst_n        (rst_n),
      .enq_valid    (enq_valid),
      .enq_flow     (enq_flow),
      .enq_length   (enq_length),
      .enq_handle   (enq_handle),
      .tx_ready     (tx_ready),
      .disc_ready   (disc_ready),
      .watch_older  (watch_older),
      .watch_younger(watch_younger),
      .threshold_cfg(threshold_cfg),
      .class_cfg    (class_cfg)
  );

`ifdef FORMAL

  // Ports of the unit that holds a_head_present
  // The check is stated on the class counts of sqm_departure_heads, which no
  // port of the block shows, so the unit's ports are read by name.
  logic phase_a;
  logic head_valid[NUM_CLASSES];
  logic held[NUM_CLASSES];
  logic removal_with_next;

  assign phase_a = u_proof.u_top.u_departure.u_heads.i_phase_a;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      head_valid[c] = u_proof.u_top.u_departure.u_heads.o_head_valid[c];
      held[c] = (u_proof.u_top.u_departure.u_heads.i_class_count[c] -
          15'(u_proof.u_top.u_departure.u_heads.i_pending_valid &&
          (u_proof.u_top.u_departure.u_heads.i_pending_class == class_id_t'(c)))) != '0;
    end
  end

  // Check every class that holds a visible flow has its head at slot start
  always_comb begin
    if (rst_n && phase_a) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        assert (!held[c] || head_valid[c]);
      end
    end
  end

  // Reach a departure that leaves its class a packet, two flows in one class
  // and a pushout that leaves its class a packet
  assign removal_with_next = u_proof.departure && !u_proof.u_top.u_virtual_time.i_step1_empty;

  always_comb begin
    if (rst_n) begin
      c_removal_with_next : cover (removal_with_next);
      c_two_flows : cover (phase_a && (u_proof.u_top.u_departure.u_heads.i_class_count[0] > 15'd1));
      c_pushout_with_next : cover (u_proof.pushout && !u_proof.u_top.u_virtual_time.i_step3_empty);
    end
  end

`endif

endmodule

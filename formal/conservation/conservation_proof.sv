// Handle conservation proof harness

module conservation_proof
  import sqm_pkg::*;
#(
    parameter int unsigned NUM_FLOWS         = 16,
    parameter int unsigned NUM_CELLS         = 16,
    parameter int unsigned NUM_DELAY_CLASSES = 1,
    parameter int unsigned BUCKETS_PER_ZONE  = 64,
    // The testbench drives the reset in simulation.
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned RESET_CYCLES      = 1,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned CONFIG_FLOWS      = 2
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

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned SUM_W = 16;
  localparam int unsigned STEP_W = $clog2(CONFIG_FLOWS + 3);
  localparam logic [WEIGHT_W-1:0] WEIGHT_BASE = WEIGHT_W'(256);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SUM_W-1:0] sum_t;

  // Design under proof
  // Class, read data and error are not part of any check.
  /* verilator lint_off UNUSEDSIGNAL */
  class_id_t        tx_class;
  class_id_t        disc_class;
  logic      [31:0] prdata;
  logic             pslverr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             enq_ready;
  logic             tx_valid;
  handle_t          tx_handle;
  length_t          tx_length;
  flow_id_t         tx_flow;
  logic             disc_valid;
  handle_t          disc_handle;
  length_t          disc_length;
  flow_id_t         disc_flow;
  logic      [ 2:0] disc_reason;
  logic             psel;
  logic             penable;
  logic             pwrite;
  logic      [17:0] paddr;
  logic      [31:0] pwdata;
  logic             pready;

  sqm_top #(
      .NUM_FLOWS        (NUM_FLOWS),
      .NUM_CELLS        (NUM_CELLS),
      .NUM_DELAY_CLASSES(NUM_DELAY_CLASSES),
      .BUCKETS_PER_ZONE (BUCKETS_PER_ZONE)
  ) u_top (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_enq_valid  (enq_valid),
      .o_enq_ready  (enq_ready),
      .i_enq_flow   (enq_flow),
      .i_enq_length (enq_length),
      .i_enq_handle (enq_handle),
      .o_tx_valid   (tx_valid),
      .i_tx_ready   (tx_ready),
      .o_tx_handle  (tx_handle),
      .o_tx_length  (tx_length),
      .o_tx_flow    (tx_flow),
      .o_tx_class   (tx_class),
      .o_disc_valid (disc_valid),
      .i_disc_ready (disc_ready),
      .o_disc_handle(disc_handle),
      .o_disc_length(disc_length),
      .o_disc_flow  (disc_flow),
      .o_disc_class (disc_class),
      .o_disc_reason(disc_reason),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (4'hF),
      .i_pprot      (3'b000),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr)
  );

  // Write the threshold, the enable bit and two flows, then stay idle
  // The enable bit goes first so that enqueues meet the flow writes.
  logic [STEP_W-1:0] step_r;
  logic              access_r;
  logic              apb_done;

  assign apb_done = (step_r == STEP_W'(2 + CONFIG_FLOWS));

  always_comb begin
    paddr  = '0;
    pwdata = '0;
    case (step_r)
      STEP_W'(0): begin
        paddr  = ADDR_THRESHOLD;
        pwdata = 32'(threshold_cfg);
      end
      STEP_W'(1): begin
        paddr  = ADDR_CTRL;
        pwdata = 32'd1;
      end
      default: begin
        paddr = ADDR_FLOW_BASE + APB_ADDR_W'(4 * (32'(step_r) - 2));
        pwdata = {
          1'b1,
          3'b000,
          class_cfg[(32'(step_r)-2)*CLASS_W+:CLASS_W],
          WEIGHT_BASE * WEIGHT_W'(32'(step_r) - 1)
        };
      end
    endcase
  end

  assign psel    = rst_n && !apb_done;
  assign penable = psel && access_r;
  assign pwrite  = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_r   <= '0;
      access_r <= 1'b0;
    end else if (psel && !access_r) begin
      access_r <= 1'b1;
    end else if (penable && pready) begin
      access_r <= 1'b0;
      step_r   <= step_r + 1'b1;
    end
  end

  // Port transfers
  logic enq_fire;
  logic tx_fire;
  logic disc_fire;
  logic pushout_fire;

  assign enq_fire = enq_valid && enq_ready;
  assign tx_fire = tx_valid && tx_ready;
  assign disc_fire = disc_valid && disc_ready;
  assign pushout_fire = disc_fire && (disc_reason inside {3'(REASON_PUSHOUT_FULL), 3'(REASON_PUSHOUT_THRESHOLD)});

  // Count every descriptor and the cells of every legal length
  function automatic sum_t legal_cells(input flow_id_t flow, input length_t length);
    if ((32'(flow) < NUM_FLOWS) && (length >= length_t'(MIN_LENGTH)) &&
        (length <= length_t'(MAX_LENGTH))) begin
      return sum_t'(length_cells(length));
    end
    return '0;
  endfunction

  count_t accepted_r;
  count_t left_r;
  sum_t   pending_cells_r;
  count_t leaving;

  assign leaving = count_t'(tx_fire) + count_t'(disc_fire);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_r      <= '0;
      left_r          <= '0;
      pending_cells_r <= '0;
    end else begin
      accepted_r <= accepted_r + count_t'(enq_fire);
      left_r <= left_r + leaving;
      pending_cells_r <= pending_cells_r + (enq_fire ? legal_cells(
          enq_flow, enq_length
      ) : '0) - (tx_fire ? legal_cells(
          tx_flow, tx_length
      ) : '0) - (disc_fire ? legal_cells(
          disc_flow, disc_length
      ) : '0);
    end
  end

  // Follow the two watched handles
  logic           older_accept;
  logic           younger_accept;
  logic           older_tx;
  logic           younger_tx;
  logic           older_pushout;
  logic           younger_pushout;
  logic           older_leave;
  logic     [1:0] older_accepted_r;
  logic     [1:0] older_left_r;
  logic           younger_accepted_r;
  logic           older_tx_r;
  logic           younger_tx_r;
  logic           older_pushout_r;
  logic           younger_pushout_r;
  flow_id_t       older_flow_r;
  flow_id_t       younger_flow_r;
  logic           same_flow;

  assign older_accept = enq_fire && (enq_handle == watch_older);
  assign younger_accept = enq_fire && (enq_handle == watch_younger);
  assign older_tx = tx_fire && (tx_handle == watch_older);
  assign younger_tx = tx_fire && (tx_handle == watch_younger);
  assign older_pushout = pushout_fire && (disc_handle == watch_older);
  assign younger_pushout = pushout_fire && (disc_handle == watch_younger);
  assign older_leave = older_tx || (disc_fire && (disc_handle == watch_older));
  assign same_flow       = (older_accepted_r != 2'd0) && younger_accepted_r &&
      (older_flow_r == younger_flow_r);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older_accepted_r   <= '0;
      older_left_r       <= '0;
      younger_accepted_r <= 1'b0;
      older_tx_r         <= 1'b0;
      younger_tx_r       <= 1'b0;
      older_pushout_r    <= 1'b0;
      younger_pushout_r  <= 1'b0;
    end else begin
      older_accepted_r   <= older_accepted_r + 2'(older_accept);
      older_left_r       <= older_left_r + 2'(older_leave);
      younger_accepted_r <= younger_accepted_r || younger_accept;
      older_tx_r         <= older_tx_r || older_tx;
      younger_tx_r       <= younger_tx_r || younger_tx;
      older_pushout_r    <= older_pushout_r || older_pushout;
      younger_pushout_r  <= younger_pushout_r || younger_pushout;
    end
  end

  always_ff @(posedge clk) begin
    if (older_accept) begin
      older_flow_r <= enq_flow;
    end
    if (younger_accept) begin
      younger_flow_r <= enq_flow;
    end
  end

  // Environment state of the enqueue stream
  logic     enq_held_r;
  flow_id_t enq_flow_r;
  length_t  enq_length_r;
  handle_t  enq_handle_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enq_held_r <= 1'b0;
    end else begin
      enq_held_r <= enq_valid && !enq_ready;
    end
  end

  always_ff @(posedge clk) begin
    enq_flow_r   <= enq_flow;
    enq_length_r <= enq_length;
    enq_handle_r <= enq_handle;
  end

  // Design state of the output streams
  logic          tx_held_r;
  handle_t       tx_handle_r;
  logic          disc_held_r;
  handle_t       disc_handle_r;
  logic    [2:0] disc_reason_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_held_r   <= 1'b0;
      disc_held_r <= 1'b0;
    end else begin
      tx_held_r   <= tx_valid && !tx_ready;
      disc_held_r <= disc_valid && !disc_ready;
    end
  end

  always_ff @(posedge clk) begin
    tx_handle_r   <= tx_handle;
    disc_handle_r <= disc_handle;
    disc_reason_r <= disc_reason;
  end

`ifdef FORMAL

  // Start in reset, then stay out of it
  // The solver takes the initial value as the first state of every trace.
  /* verilator lint_off PROCASSINIT */
  logic [2:0] reset_count_r = 3'd0;
  /* verilator lint_on PROCASSINIT */
  logic started;
  logic [CONFIG_FLOWS*CLASS_W-1:0] class_cfg_r;
  logic [OCC_W:0] threshold_cfg_r;
  handle_t watch_older_r;
  handle_t watch_younger_r;

  assign started = (reset_count_r != 3'd0);

  always_ff @(posedge clk) begin
    if (reset_count_r != 3'(RESET_CYCLES)) begin
      reset_count_r <= reset_count_r + 1'b1;
    end
    class_cfg_r     <= class_cfg;
    threshold_cfg_r <= threshold_cfg;
    watch_older_r   <= watch_older;
    watch_younger_r <= watch_younger;
  end

  always_comb begin
    assume (rst_n == (reset_count_r == 3'(RESET_CYCLES)));
  end

  // Hold the configuration and the watched handles
  always_comb begin
    if (started) begin
      assume (class_cfg == class_cfg_r);
      assume (threshold_cfg == threshold_cfg_r);
      assume (watch_older == watch_older_r);
      assume (watch_younger == watch_younger_r);
    end
  end

  // Constrain the enqueue stream
  // Flows 0 and 1 are configured, flow 2 stays disabled and NUM_FLOWS is
  // unknown, which keeps every kind of descriptor and shrinks the search.
  always_comb begin
    assume ((32'(enq_flow) <= CONFIG_FLOWS) || (32'(enq_flow) == NUM_FLOWS));
    assume (watch_older != watch_younger);
    if (enq_held_r) begin
      assume (enq_valid);
      assume (enq_flow == enq_flow_r);
      assume (enq_length == enq_length_r);
      assume (enq_handle == enq_handle_r);
    end
    if (older_accepted_r != 2'd0) begin
      assume (enq_handle != watch_older);
    end
    if (younger_accepted_r || (older_accepted_r == 2'd0)) begin
      assume (enq_handle != watch_younger);
    end
  end

  // Check conservation, ordering and the output handshakes
  always_comb begin
    if (rst_n) begin
      assert (left_r + leaving <= accepted_r);
      assert ((older_left_r + 2'(older_leave)) <= older_accepted_r);
      assert (sum_t'(u_top.u_admission.occupancy_r) <= pending_cells_r);
      assert (!(older_tx && younger_tx_r && same_flow));
      assert (!(older_pushout && younger_pushout_r && same_flow));
      assert (!(tx_held_r && !(tx_valid && (tx_handle == tx_handle_r))));
      assert (!(disc_held_r && !(disc_valid && (disc_handle == disc_handle_r) &&
          (disc_reason == disc_reason_r))));
    end
  end

  // Removals of the slots, seen at the virtual time unit
  // Its step ports are the only place where a slot's departure and pushout
  // and the restart of an emptied class show, so they are read by name.
  logic      phase_b;
  logic      departure;
  logic      pushout;
  class_id_t departure_class;
  class_id_t pushout_class;
  logic      pushout_empties;
  logic      departure_seen_r;
  logic      pushout_seen_r;
  class_id_t departure_class_r;
  class_id_t pushout_class_r;

  assign phase_b = u_top.u_virtual_time.i_phase_b;
  assign departure = phase_b && u_top.u_virtual_time.i_step1_valid;
  assign pushout = phase_b && u_top.u_virtual_time.i_step3_valid;
  assign departure_class = u_top.u_virtual_time.i_step1_class;
  assign pushout_class = u_top.u_virtual_time.i_step3_class;
  assign pushout_empties = pushout && u_top.u_virtual_time.i_step3_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      departure_seen_r <= 1'b0;
      pushout_seen_r   <= 1'b0;
    end else if (phase_b) begin
      departure_seen_r <= departure;
      pushout_seen_r   <= pushout;
    end
  end

  always_ff @(posedge clk) begin
    if (phase_b) begin
      departure_class_r <= departure_class;
      pushout_class_r   <= pushout_class;
    end
  end

  // Reach a pushout, a full discard, a restart by pushout and removals in
  // consecutive slots of one class
  always_comb begin
    if (rst_n) begin
      c_pushout : cover (pushout_fire);
      c_full_discard : cover (disc_fire && (disc_reason == 3'(REASON_PUSHOUT_FULL)));
      c_restart_by_pushout : cover (pushout_empties);
      c_departure_after_pushout :
      cover (departure && pushout_seen_r && (departure_class == pushout_class_r));
      c_pushout_after_departure :
      cover (pushout && departure_seen_r && (pushout_class == departure_class_r));
    end
  end

`else

  // Environment rules, checked in simulation
  a_enq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_held_r |-> (enq_valid && (enq_flow == enq_flow_r) && (enq_length == enq_length_r) &&
      (enq_handle == enq_handle_r)));
  a_watch_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (older_accepted_r != 2'd0) |-> !(enq_fire && (enq_handle == watch_older)));

  // Nothing leaves more often than it arrived
  a_left_le_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) (left_r + leaving) <= accepted_r);

  // The watched handle leaves once at most, and only after it was accepted
  a_watch_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      older_leave |-> ((older_accepted_r == 2'd1) && (older_left_r == 2'd0)));

  // Buffered cells belong to descriptors that have not left
  a_occupancy_pending :
  assert property (@(posedge clk) disable iff (!rst_n) sum_t'(u_top.u_admission.occupancy_r) <= pending_cells_r);

  // Packets of one flow leave each stream in arrival order
  a_tx_order :
  assert property (@(posedge clk) disable iff (!rst_n) (younger_tx_r && same_flow) |-> !older_tx);
  a_pushout_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (younger_pushout_r && same_flow) |-> !older_pushout);

  // Output payload held until the transfer
  a_tx_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_held_r |-> (tx_valid && (tx_handle == tx_handle_r)));
  a_disc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      disc_held_r |-> (disc_valid && (disc_handle == disc_handle_r) &&
      (disc_reason == disc_reason_r)));

`endif

endmodule

// Random stimulus for the conservation harness

module conservation_tb;
  import sqm_pkg::*;

  localparam int unsigned NUM_FLOWS = 16;
  localparam int unsigned NUM_CELLS = 16;
  localparam int unsigned NUM_DELAY_CLASSES = 1;
  localparam int unsigned BUCKETS_PER_ZONE = 64;
  localparam int unsigned CONFIG_FLOWS = 2;
  localparam int unsigned DRAIN_CYCLES = 4000;

  logic                                   clk;
  logic                                   rst_n;
  logic                                   enq_valid;
  flow_id_t                               enq_flow;
  length_t                                enq_length;
  handle_t                                enq_handle;
  logic                                   tx_ready;
  logic                                   disc_ready;
  handle_t                                watch_older;
  handle_t                                watch_younger;
  logic        [                 OCC_W:0] threshold_cfg;
  logic        [CONFIG_FLOWS*CLASS_W-1:0] class_cfg;

  int unsigned                            cycles;
  int unsigned                            seed;
  int unsigned                            ready_percent;
  int unsigned                            reset_cycles;
  int unsigned                            transmits;
  int unsigned                            pushouts;
  int unsigned                            invalids;
  logic                                   feeding;
  handle_t                                next_handle;

  conservation_proof #(
      .NUM_FLOWS        (NUM_FLOWS),
      .NUM_CELLS        (NUM_CELLS),
      .NUM_DELAY_CLASSES(NUM_DELAY_CLASSES),
      .BUCKETS_PER_ZONE (BUCKETS_PER_ZONE)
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

  // Pick a flow, mostly a configured one
  function automatic flow_id_t pick_flow();
    int unsigned roll;
    roll = $urandom_range(99);
    if (roll < 80) begin
      return flow_id_t'($urandom_range(CONFIG_FLOWS - 1));
    end else if (roll < 90) begin
      return flow_id_t'($urandom_range(NUM_FLOWS - 1));
    end
    return flow_id_t'(NUM_FLOWS + $urandom_range(100));
  endfunction

  // Pick a length that fits the buffer, or an illegal one
  function automatic length_t pick_length();
    int unsigned roll;
    roll = $urandom_range(99);
    if (roll < 70) begin
      return length_t'($urandom_range(512, MIN_LENGTH));
    end else if (roll < 90) begin
      return length_t'($urandom_range(NUM_CELLS * CELL_BYTES, 513));
    end else if (roll < 95) begin
      return length_t'($urandom_range(MIN_LENGTH - 1));
    end
    return length_t'($urandom_range(16383, MAX_LENGTH + 1));
  endfunction

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Drive the streams
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enq_valid   <= 1'b0;
      next_handle <= handle_t'(1);
      tx_ready    <= 1'b0;
      disc_ready  <= 1'b0;
    end else begin
      if (!enq_valid || u_proof.enq_ready) begin
        if (u_proof.enq_ready && enq_valid) begin
          next_handle <= next_handle + 1'b1;
        end
        enq_valid  <= feeding && ($urandom_range(99) < 60);
        enq_flow   <= pick_flow();
        enq_length <= pick_length();
        enq_handle <= (u_proof.enq_ready && enq_valid) ? next_handle + 1'b1 : next_handle;
      end
      tx_ready   <= !feeding || ($urandom_range(99) < ready_percent);
      disc_ready <= !feeding || ($urandom_range(99) < ready_percent);
    end
  end

  // Count the outputs by kind
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      transmits <= 0;
      pushouts  <= 0;
      invalids  <= 0;
    end else begin
      transmits <= transmits + 32'(u_proof.tx_fire);
      pushouts  <= pushouts + 32'(u_proof.pushout_fire);
      invalids  <= invalids + 32'(u_proof.disc_fire && !u_proof.pushout_fire);
    end
  end

  // Run the traffic with a reset in the middle, then drain and compare the counts
  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 3;
    void'($urandom(seed));
    ready_percent = $urandom_range(90, 40);
    watch_older = handle_t'($urandom_range(40, 1));
    watch_younger = watch_older + handle_t'($urandom_range(6, 1));
    threshold_cfg = (OCC_W + 1)'($urandom_range(NUM_CELLS / 2, 1));
    class_cfg = {CLASS_W'($urandom_range(1)), CLASS_W'($urandom_range(1))};
    $display(
        "seed %0d: %0d cycles, resets of %0d cycles, ready %0d%%, threshold %0d, watch %0d and %0d",
        seed, cycles, reset_cycles, ready_percent, threshold_cfg, watch_older, watch_younger);
    feeding = 1'b1;
    rst_n   = 1'b0;
    repeat (reset_cycles) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned n = 0; n < cycles; n += 5000) begin
      repeat (5000) @(posedge clk);
      $display("cycle %0d: %0d accepted, %0d left", n + 5000, u_proof.accepted_r, u_proof.left_r);
      if (n == 5000) begin
        $display("reset under traffic");
        rst_n <= 1'b0;
        repeat (reset_cycles) @(posedge clk);
        rst_n <= 1'b1;
      end
    end
    feeding <= 1'b0;
    repeat (DRAIN_CYCLES) @(posedge clk);
    $display("drained: %0d accepted, %0d left, occupancy %0d", u_proof.accepted_r, u_proof.left_r,
             u_proof.u_top.u_admission.occupancy_r);
    $display("since reset: %0d transmitted, %0d pushed out, %0d invalid", transmits, pushouts,
             invalids);
    $display("watched handles: accepted %0d and %0d, left %0d, %0d on transmit",
             u_proof.older_accepted_r, u_proof.younger_accepted_r, u_proof.older_left_r,
             32'(u_proof.older_tx_r) + 32'(u_proof.younger_tx_r));
    if ((u_proof.accepted_r == u_proof.left_r) && (u_proof.u_top.u_admission.occupancy_r == '0) &&
        (u_proof.accepted_r != '0)) begin
      $display("PASS: conservation harness, seed %0d", seed);
    end else begin
      $display("FAIL: conservation harness, seed %0d", seed);
    end
    $finish;
  end

endmodule

// Narrowed conservation proof harness

module conservation_narrow_proof
  import sqm_pkg::*;
#(
    parameter int unsigned       NUM_CELLS    = 128,
    parameter int unsigned       RESET_CYCLES = 3,
    parameter int unsigned       LEAD         = 5,
    parameter logic        [7:0] LEAD_FLOWS   = 8'b0001_0001,
    parameter logic        [7:0] LEAD_JUMBOS  = 8'b0000_0000,
    parameter bit                WIDE_LENGTHS = 1'b0
) (
    input logic    clk,
    input logic    enq_flow_odd,
    input length_t enq_length,
    input handle_t enq_handle,
    input logic    tx_ready,
    input logic    disc_ready,
    input handle_t watch_older,
    input handle_t watch_younger
);

  localparam int unsigned CONFIG_FLOWS = 2;
  localparam logic [OCC_W:0] THRESHOLD = '0;
  localparam logic [3:0] ALL_CREDITS = 4'(TX_DEPTH);
  localparam int unsigned FULL_BYTES = (NUM_CELLS - FULL_MARGIN) * CELL_BYTES;

  // Flow 0 in class 0 and flow 1 in class 1
  localparam logic [CONFIG_FLOWS*CLASS_W-1:0] CLASSES = {CLASS_W'(1), CLASS_W'(0)};

  // Reset counter
  // The initial value is the first state of the proof and of the simulated prefix.
  logic [2:0] reset_count_r = 3'd0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (reset_count_r != 3'(RESET_CYCLES)) begin
      reset_count_r <= reset_count_r + 1'b1;
    end
  end

  assign rst_n = (reset_count_r == 3'(RESET_CYCLES));

  // Fix the first descriptors
  // The first LEAD transfers take the flows of LEAD_FLOWS and are jumbo frames
  // where LEAD_JUMBOS is set, else 64 bytes (bit i for transfer i), so the
  // solver follows them without a choice.
  logic    lead;
  logic    flow_odd;
  length_t length;

  assign lead = (u_proof.accepted_r < 16'(LEAD));
  assign flow_odd = lead ? LEAD_FLOWS[u_proof.accepted_r[2:0]] : enq_flow_odd;
  assign length   = !lead ? enq_length :
      LEAD_JUMBOS[u_proof.accepted_r[2:0]] ? length_t'(MAX_LENGTH) : length_t'(MIN_LENGTH);

  // Conservation harness, offered a descriptor in every cycle
  conservation_proof #(
      .NUM_CELLS   (NUM_CELLS),
      .RESET_CYCLES(RESET_CYCLES),
      .CONFIG_FLOWS(CONFIG_FLOWS)
  ) u_proof (
      .clk          (clk),
      .rst_n        (rst_n),
      .enq_valid    (1'b1),
      .enq_flow     (flow_id_t'(flow_odd)),
      .enq_length   (length),
      .enq_handle   (enq_handle),
      .tx_ready     (tx_ready),
      .disc_ready   (disc_ready),
      .watch_older  (watch_older),
      .watch_younger(watch_younger),
      .threshold_cfg(THRESHOLD),
      .class_cfg    (CLASSES)
  );

  // Count slot departures up to the transmit credits
  logic [3:0] departures_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      departures_r <= '0;
    end else if (u_proof.departure && (departures_r != ALL_CREDITS)) begin
      departures_r <= departures_r + 1'b1;
    end
  end

  // Hold the transmit stream stalled until every credit is spent
  // Lengths are 64 bytes or a jumbo frame, or any length of no more cells
  // than the full mark, so the prepared compare occupancy > full mark - cells
  // is exact.
  always_comb begin
    if (departures_r != ALL_CREDITS) begin
      assume (!tx_ready);
    end
    if (WIDE_LENGTHS) begin
      assume (enq_length <= length_t'(FULL_BYTES));
    end else begin
      assume ((enq_length == length_t'(MIN_LENGTH)) || (enq_length == length_t'(MAX_LENGTH)));
    end
  end

endmodule

// Transmit queue and credits

module sqm_departure_tx
  import sqm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_phase_b,

    // Departure decided in phase A, its entry known in phase B
    input  logic     i_depart,
    output logic     o_credit,
    input  logic     i_entry_valid,
    input  tx_desc_t i_entry,

    output logic     o_tx_valid,
    input  logic     i_tx_ready,
    output tx_desc_t o_tx_desc
);

  localparam logic [3:0] ALL_CREDITS = 4'(TX_DEPTH);
  localparam int unsigned CREDIT_DELAY = CREDIT_LATENCY - 1;

  logic                        transfer;
  logic     [CREDIT_DELAY-1:0] transfer_r;
  logic     [             3:0] credits_r;
  logic                        stage_valid_r;
  tx_desc_t                    stage_r;
  logic                        push;
  logic                        empty;
  logic                        full;

  // Return a credit CREDIT_LATENCY cycles after its transfer
  assign transfer = o_tx_valid && i_tx_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      transfer_r <= '0;
      credits_r  <= ALL_CREDITS;
    end else begin
      transfer_r <= CREDIT_DELAY'({transfer_r, transfer});
      credits_r  <= credits_r + 4'(transfer_r[CREDIT_DELAY-1]) - 4'(i_depart);
    end
  end

  assign o_credit = (credits_r != '0);

  // Push at S(k) + 3, so the entry is visible at S(k) + 4
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else if (i_phase_b) begin
      stage_valid_r <= i_entry_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_phase_b) begin
      stage_r <= i_entry;
    end
  end

  assign push = i_phase_b && stage_valid_r;

  sqm_fifo #(
      .WIDTH($bits(tx_desc_t)),
      .DEPTH(TX_DEPTH)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (push),
      .i_push_data(stage_r),
      .i_pop      (transfer),
      .o_pop_data (o_tx_desc),
      .o_empty    (empty),
      .o_full     (full),
      // Credits bound the queue, so its count is not needed.
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_tx_valid = i_rst_n && !empty;

`ifndef SYNTHESIS

  // Check the credits bound the queue
  property p_credits;
    @(posedge i_clk) disable iff (!i_rst_n)
    (credits_r <= ALL_CREDITS) && (!push || !full || transfer) && (!i_depart || o_credit);
  endproperty
  a_credits :
  assert property (p_credits);

  // Check the payload holds until the transfer
  property p_held;
    @(posedge i_clk) disable iff (!i_rst_n) (o_tx_valid && !i_tx_ready) |=> o_tx_valid;
  endproperty
  a_held :
  assert property (p_held);

`endif

endmodule

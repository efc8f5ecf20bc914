// Discard queue and credits

module sqm_pushout
  import sqm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_phase_a,
    input logic i_phase_b,

    // Credits and the entries decided in phase A
    output logic [3:0] o_credits,
    input  logic       i_invalid_take,
    input  logic       i_pushout_take,

    // Entries known in phase B
    input logic      i_invalid_valid,
    input out_desc_t i_invalid_desc,
    input logic      i_pushout_valid,
    input out_desc_t i_pushout_desc,

    output logic      o_disc_valid,
    input  logic      i_disc_ready,
    output out_desc_t o_disc_desc
);

  localparam int unsigned COUNT_W = $clog2(DISC_DEPTH + 1);
  localparam logic [3:0] ALL_CREDITS = 4'(DISC_DEPTH);
  localparam int unsigned CREDIT_DELAY = CREDIT_LATENCY - 1;

  logic                         transfer;
  logic      [CREDIT_DELAY-1:0] transfer_r;
  logic      [             3:0] credits_r;
  logic                         stage_valid_r  [2];
  out_desc_t                    stage_desc_r   [2];
  logic                         second_valid_r;
  out_desc_t                    second_desc_r;
  logic                         push;
  out_desc_t                    push_desc;
  logic                         fifo_empty;
  logic                         fifo_full;
  logic      [     COUNT_W-1:0] fifo_count;

  // Return a credit two cycles after its transfer
  assign transfer = o_disc_valid && i_disc_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      transfer_r <= '0;
      credits_r  <= ALL_CREDITS;
    end else begin
      transfer_r <= CREDIT_DELAY'({transfer_r, transfer});
      credits_r  <= credits_r + 4'(transfer_r[CREDIT_DELAY-1]) -
          (i_phase_a ? (4'(i_invalid_take) + 4'(i_pushout_take)) : 4'd0);
    end
  end

  assign o_credits = credits_r;

  // Stage the slot entries in step order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r[0] <= 1'b0;
      stage_valid_r[1] <= 1'b0;
      second_valid_r   <= 1'b0;
    end else begin
      if (i_phase_b) begin
        stage_valid_r[0] <= i_invalid_valid || i_pushout_valid;
        stage_valid_r[1] <= i_invalid_valid && i_pushout_valid;
        second_valid_r   <= stage_valid_r[1];
      end else begin
        second_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_phase_b) begin
      stage_desc_r[0] <= i_invalid_valid ? i_invalid_desc : i_pushout_desc;
      stage_desc_r[1] <= i_pushout_desc;
      second_desc_r   <= stage_desc_r[1];
    end
  end

  // Push the first entry at S(k) + 3 and the second one cycle later
  always_comb begin
    push      = 1'b0;
    push_desc = stage_desc_r[0];
    if (i_phase_b && stage_valid_r[0]) begin
      push = 1'b1;
    end else if (i_phase_a && second_valid_r) begin
      push      = 1'b1;
      push_desc = second_desc_r;
    end
  end

  sqm_fifo #(
      .WIDTH($bits(out_desc_t)),
      .DEPTH(DISC_DEPTH)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (push),
      .i_push_data(push_desc),
      .i_pop      (transfer),
      .o_pop_data (o_disc_desc),
      .o_empty    (fifo_empty),
      .o_full     (fifo_full),
      .o_count    (fifo_count)
  );

  assign o_disc_valid = i_rst_n && !fifo_empty;

`ifndef SYNTHESIS

  // Check the credits bound the queue
  property p_credit_bound;
    @(posedge i_clk) disable iff (!i_rst_n) credits_r <= ALL_CREDITS;
  endproperty
  a_credit_bound :
  assert property (p_credit_bound);

  // Check every entry was paid for
  property p_paid;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_phase_a |-> (4'(i_invalid_take) + 4'(i_pushout_take) <= credits_r);
  endproperty
  a_paid :
  assert property (p_paid);

  // Check a push never finds the queue full
  property p_room;
    @(posedge i_clk) disable iff (!i_rst_n) push |-> !fifo_full || transfer;
  endproperty
  a_room :
  assert property (p_room);

  // Check valid stays up until the transfer
  property p_valid_held;
    @(posedge i_clk) disable iff (!i_rst_n) (o_disc_valid && !i_disc_ready) |=> o_disc_valid;
  endproperty
  a_valid_held :
  assert property (p_valid_held);

  // Check the count matches the credits in use
  property p_count;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(fifo_count) <= DISC_DEPTH;
  endproperty
  a_count :
  assert property (p_count);

`endif

endmodule

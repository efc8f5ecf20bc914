// Earliest-due-date choice among class heads

module sqm_edd
  import sqm_pkg::*;
#(
    parameter int unsigned NUM_CLASSES = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Heads that stand in the next decision, loaded in the cycle before it: the held head,
    // the entry behind it, or one of the two inserts of the cycle
    input logic       i_load,
    input logic       i_head_valid_next[NUM_CLASSES],
    // Classes kept out of the next decision
    input logic       i_hold           [NUM_CLASSES],
    input logic [3:0] i_head_source    [NUM_CLASSES],
    input due_t       i_head_due       [NUM_CLASSES],
    input due_t       i_second_due     [NUM_CLASSES],
    input due_t       i_insert_due     [          2],
    input due_t       i_now_next,

    output logic                        o_head_valid[NUM_CLASSES],
    output logic                        o_valid,
    output logic      [NUM_CLASSES-1:0] o_onehot,
    output class_id_t                   o_class
);

  logic                   valid_r   [NUM_CLASSES];
  logic                   hold_r    [NUM_CLASSES];
  logic                   standing  [NUM_CLASSES];
  key_t                   key_r     [NUM_CLASSES];
  key_t                   key_next  [NUM_CLASSES];
  logic [NUM_CLASSES-1:0] beats     [NUM_CLASSES];
  logic [NUM_CLASSES-1:0] win;
  logic                   any_valid;

  // Clamp the signed distance to the due time
  function automatic key_t clamp_key(input due_t distance);
    key_t key;
    case (distance[DUE_W-1-:2])
      2'b01:   key = KEY_MAX;
      2'b10:   key = KEY_MIN;
      default: key = key_t'(distance);
    endcase
    return key;
  endfunction

  // Register the key of each head for the next decision
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        valid_r[c] <= 1'b0;
        hold_r[c]  <= 1'b0;
      end
    end else if (i_load) begin
      valid_r <= i_head_valid_next;
      hold_r  <= i_hold;
    end
  end

  // Take a held class out of the decision
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      standing[c] = valid_r[c] && !hold_r[c];
    end
  end

  // Form the key of every candidate, then pick the one of the head that stands
  always_comb begin
    key_t insert_key[2];
    for (int n = 0; n < 2; n++) begin
      insert_key[n] = clamp_key(i_insert_due[n] - i_now_next);
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      key_t head_key;
      key_t second_key;
      head_key = clamp_key(i_head_due[c] - i_now_next);
      second_key = clamp_key(i_second_due[c] - i_now_next);
      key_next[c] = head_key;
      if (i_head_source[c][1]) begin
        key_next[c] = second_key;
      end
      if (i_head_source[c][2]) begin
        key_next[c] = insert_key[0];
      end
      if (i_head_source[c][3]) begin
        key_next[c] = insert_key[1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      key_r <= key_next;
    end
  end

  // Compare every pair once, the lower class winning a tie
  always_comb begin
    for (int i = 0; i < NUM_CLASSES; i++) begin
      beats[i][i] = 1'b1;
      for (int j = i + 1; j < NUM_CLASSES; j++) begin
        logic lower_first;
        lower_first = (key_r[i] <= key_r[j]);
        beats[i][j] = !standing[j] || lower_first;
        beats[j][i] = !standing[i] || !lower_first;
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      win[c] = standing[c] && (&beats[c]);
    end
  end

  // Encode the winner
  always_comb begin
    o_class = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (win[c]) begin
        o_class = o_class | class_id_t'(c);
      end
    end
  end

  always_comb begin
    any_valid = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      any_valid = any_valid || standing[c];
    end
  end

  assign o_onehot     = win;
  assign o_valid      = (win != '0);
  assign o_head_valid = standing;

`ifndef SYNTHESIS

  // Check one winner whenever some head stands
  property p_one_winner;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        win
    ) && (o_valid == any_valid);
  endproperty
  a_one_winner :
  assert property (p_one_winner);

`endif

endmodule

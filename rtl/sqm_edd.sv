// Earliest-due-date choice among class heads

module sqm_edd
  import sqm_pkg::*;
#(
    parameter int unsigned NUM_CLASSES = 8
) (
    input  logic      i_head_valid[NUM_CLASSES],
    input  due_t      i_head_due  [NUM_CLASSES],
    input  due_t      i_now,
    output logic      o_valid,
    output class_id_t o_class
);

  localparam logic signed [DUE_W-1:0] LOW_CLAMP = 32'shC000_0000;
  localparam logic signed [DUE_W-1:0] HIGH_CLAMP = 32'sh3FFF_FFFF;

  key_t key[NUM_CLASSES];

  // Clamp the signed distance to the due time
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic signed [DUE_W-1:0] distance;
      distance = $signed(i_head_due[c] - i_now);
      if (distance < LOW_CLAMP) begin
        key[c] = KEY_MIN;
      end else if (distance > HIGH_CLAMP) begin
        key[c] = KEY_MAX;
      end else begin
        key[c] = key_t'(distance);
      end
    end
  end

  // Pick the smallest key, ties to the lowest class
  always_comb begin
    key_t best;
    o_valid = 1'b0;
    o_class = '0;
    best    = KEY_MAX;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (i_head_valid[c] && (!o_valid || (key[c] < best))) begin
        o_valid = 1'b1;
        o_class = class_id_t'(c);
        best    = key[c];
      end
    end
  end

endmodule

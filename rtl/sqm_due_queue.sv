// Class due queues

module sqm_due_queue
  import sqm_pkg::*;
  import sqm_departure_pkg::*;
#(
    parameter  int unsigned NUM_CLASSES = 8,
    parameter  int unsigned NUM_CELLS   = 16384,
    localparam int unsigned NODE_W      = $clog2(NUM_CELLS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_phase_a,
    input logic i_phase_b,

    // Removal and admission decided in the phase A before
    input logic      i_pop,
    input class_id_t i_pop_class,
    input logic      i_push,
    input class_id_t i_push_class,
    input due_t      i_push_due,

    // Oldest due time of each class once the slot is applied, valid in phase B
    output due_t o_oldest_next[NUM_CLASSES]
);

  typedef logic [NODE_W-1:0] node_t;
  typedef logic [NODE_W:0] count_t;

  localparam count_t ALL_NODES = count_t'(NUM_CELLS);

  // Head, second entry and tail of each queue
  count_t    count_r        [NUM_CLASSES];
  due_t      oldest_due_r   [NUM_CLASSES];
  desc_id_t  oldest_node_r  [NUM_CLASSES];
  due_t      second_due_r   [NUM_CLASSES];
  desc_id_t  second_node_r  [NUM_CLASSES];
  desc_id_t  tail_node_r    [NUM_CLASSES];

  logic      pop_here       [NUM_CLASSES];
  logic      push_here      [NUM_CLASSES];
  logic      empty          [NUM_CLASSES];
  logic      single         [NUM_CLASSES];
  logic      pair           [NUM_CLASSES];
  logic      push_first     [NUM_CLASSES];

  // Node allocation
  count_t    fresh_r;
  logic      fresh_left;
  node_t     free_head_r;
  node_t     free_tail_r;
  desc_id_t  free_rd_data;
  logic      free_pop;
  logic      free_push;
  desc_id_t  popped_node;
  desc_id_t  new_node;
  logic      pop;
  logic      push;

  // Link table and second-entry refill
  logic      link_wr_en;
  desc_id_t  link_wr_node;
  logic      link_rd_en;
  desc_id_t  link_rd_node;
  due_link_t link_wr_data;
  due_link_t link_rd_data;
  logic      refill_r;
  class_id_t refill_class_r;
  count_t    pop_count;
  desc_id_t  pop_second;
  desc_id_t  push_tail;
  logic      push_empty;

  assign pop  = i_phase_b && i_pop;
  assign push = i_phase_b && i_push;

  // Decode the slot per class
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      pop_here[c]   = pop && (i_pop_class == class_id_t'(c));
      push_here[c]  = push && (i_push_class == class_id_t'(c));
      empty[c]      = (count_r[c] == '0);
      single[c]     = (count_r[c] == count_t'(1));
      pair[c]       = (count_r[c] == count_t'(2));
      push_first[c] = push_here[c] && (pop_here[c] ? single[c] : empty[c]);
    end
  end

  // Select the popped and the appended class
  always_comb begin
    popped_node = '0;
    pop_second  = '0;
    pop_count   = '0;
    push_tail   = '0;
    push_empty  = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (i_pop_class == class_id_t'(c)) begin
        popped_node = oldest_node_r[c];
        pop_second  = second_node_r[c];
        pop_count   = count_r[c];
      end
      if (i_push_class == class_id_t'(c)) begin
        push_tail  = tail_node_r[c];
        push_empty = empty[c];
      end
    end
  end

  // Form the oldest due time after the slot
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      o_oldest_next[c] = oldest_due_r[c];
      if (pop_here[c]) begin
        o_oldest_next[c] = second_due_r[c];
      end
      if (push_first[c]) begin
        o_oldest_next[c] = i_push_due;
      end
    end
  end

  // Pick the node of an admission
  // A pop in the same slot hands its node straight over, so the free list sees at most one
  // operation per slot and never a pop and a push together.
  assign fresh_left = (fresh_r != ALL_NODES);
  assign new_node = (pop && push) ? popped_node :
      fresh_left ? desc_id_t'(fresh_r[NODE_W-1:0]) : free_rd_data;
  assign free_pop = push && !pop && !fresh_left;
  assign free_push = pop && !push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r     <= '0;
      free_head_r <= '0;
      free_tail_r <= '0;
    end else begin
      if (push && !pop && fresh_left) begin
        fresh_r <= fresh_r + 1'b1;
      end
      if (free_pop) begin
        free_head_r <= free_head_r + 1'b1;
      end
      if (free_push) begin
        free_tail_r <= free_tail_r + 1'b1;
      end
    end
  end

  // Free nodes, read in phase A for the admission of phase B
  sqm_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(DESC_MAX_W)
  ) u_free (
      .i_clk    (i_clk),
      .i_rd_en  (i_phase_a),
      .i_rd_addr(free_head_r),
      .o_rd_data(free_rd_data),
      .i_wr_en  (free_push),
      .i_wr_addr(free_tail_r),
      .i_wr_data(popped_node)
  );

  // Link the admission behind the tail of its class
  assign link_wr_en   = push && !push_empty;
  assign link_wr_node = push_tail;
  assign link_wr_data = '{node: new_node, due: i_push_due};

  // Read the entry behind the second one when a pop moves the second one up
  assign link_rd_en   = pop && (pop_count > count_t'(2));
  assign link_rd_node = pop_second;

  sqm_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH($bits(due_link_t))
  ) u_link (
      .i_clk    (i_clk),
      .i_rd_en  (link_rd_en),
      .i_rd_addr(NODE_W'(link_rd_node)),
      .o_rd_data(link_rd_data),
      .i_wr_en  (link_wr_en),
      .i_wr_addr(NODE_W'(link_wr_node)),
      .i_wr_data(link_wr_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refill_r <= 1'b0;
    end else begin
      refill_r <= link_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (link_rd_en) begin
      refill_class_r <= i_pop_class;
    end
  end

  // Count the entries of each class
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        count_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (push_here[c] && !pop_here[c]) begin
          count_r[c] <= count_r[c] + 1'b1;
        end else if (pop_here[c] && !push_here[c]) begin
          count_r[c] <= count_r[c] - 1'b1;
        end
      end
    end
  end

  // Move the head, second entry and tail of each class
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    always_ff @(posedge i_clk) begin
      if (pop_here[c]) begin
        oldest_due_r[c]  <= second_due_r[c];
        oldest_node_r[c] <= second_node_r[c];
      end
      if (push_first[c]) begin
        oldest_due_r[c]  <= i_push_due;
        oldest_node_r[c] <= new_node;
      end

      if (push_here[c] && (pop_here[c] ? pair[c] : single[c])) begin
        second_due_r[c]  <= i_push_due;
        second_node_r[c] <= new_node;
      end
      if (i_phase_a && refill_r && (refill_class_r == class_id_t'(c))) begin
        second_due_r[c]  <= link_rd_data.due;
        second_node_r[c] <= link_rd_data.node;
      end

      if (push_here[c]) begin
        tail_node_r[c] <= new_node;
      end
    end
  end

`ifndef SYNTHESIS

  count_t free_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_count_r <= '0;
    end else begin
      free_count_r <= free_count_r + count_t'(free_push) - count_t'(free_pop);
    end
  end

  // Check a pop always finds an entry
  property p_pop_nonempty;
    @(posedge i_clk) disable iff (!i_rst_n) pop |-> (pop_count != '0);
  endproperty
  a_pop_nonempty :
  assert property (p_pop_nonempty);

  // Check an admission always finds a free node
  property p_node_free;
    @(posedge i_clk) disable iff (!i_rst_n) free_pop |-> (free_count_r != '0);
  endproperty
  a_node_free :
  assert property (p_node_free);

  // Check the refill lands in the phase A after its pop
  property p_refill_in_phase_a;
    @(posedge i_clk) disable iff (!i_rst_n) refill_r |-> i_phase_a;
  endproperty
  a_refill_in_phase_a :
  assert property (p_refill_in_phase_a);

  // Check the link read never meets the write of its cycle
  property p_link_no_collision;
    @(posedge i_clk) disable iff (!i_rst_n)
    (link_rd_en && link_wr_en) |-> (link_rd_node != link_wr_node);
  endproperty
  a_link_no_collision :
  assert property (p_link_no_collision);

`endif

endmodule

// Queue memory tables, sweep and slot phase

module sqm_queue_mem
  import sqm_pkg::*;
  import sqm_departure_pkg::*;
#(
    parameter  int unsigned NUM_FLOWS        = 16384,
    parameter  int unsigned NUM_CELLS        = 16384,
    parameter  int unsigned NUM_CLASSES      = 8,
    parameter  int unsigned BUCKETS_PER_ZONE = 4096,
    localparam int unsigned FLOW_IDX_W       = $clog2(NUM_FLOWS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Core IDs carry the widest width of every build, and the tables use the low bits.
    /* verilator lint_off UNUSEDSIGNAL */

    output logic o_init_done,
    output logic o_slot_phase,

    // Admission lookup
    input  logic                       i_lookup_valid,
    input  logic      [FLOW_IDX_W-1:0] i_lookup_flow,
    output flow_cfg_t                  o_lookup_cfg,

    // Flow table access from the registers
    input  logic                       i_flow_req_valid,
    input  logic                       i_flow_req_write,
    input  logic      [FLOW_IDX_W-1:0] i_flow_req_flow,
    input  flow_cfg_t                  i_flow_req_cfg,
    output logic                       o_flow_req_ready,
    output logic                       o_flow_rsp_valid,
    output logic                       o_flow_rsp_refused,
    output flow_cfg_t                  o_flow_rsp_cfg,

    // New weight of a flow, for the entries that hold it
    output logic     o_weight_valid,
    output flow_id_t o_weight_flow,
    output weight_t  o_weight,

    // Flow configuration
    input  logic      i_cfg_rd_en,
    input  flow_id_t  i_cfg_rd_flow,
    output flow_cfg_t o_cfg_rd_data,

    // Flow state
    input  logic        i_state_rd_en,
    input  flow_id_t    i_state_rd_flow,
    output flow_state_t o_state_rd_data,
    input  logic        i_state_wr_en,
    input  flow_id_t    i_state_wr_flow,
    input  flow_state_t i_state_wr_data,

    // Descriptor
    input  logic     i_desc_rd_en,
    input  desc_id_t i_desc_rd_addr,
    output desc_t    o_desc_rd_data,
    input  logic     i_desc_wr_en,
    input  desc_id_t i_desc_wr_addr,
    input  desc_t    i_desc_wr_data,

    // Descriptor link
    input  logic       i_link_rd_en,
    input  desc_id_t   i_link_rd_addr,
    output desc_link_t o_link_rd_data,
    input  logic       i_link_wr_en,
    input  desc_id_t   i_link_wr_addr,
    input  desc_link_t i_link_wr_data,

    // Descriptor link, walker copy written with the first
    input  logic       i_wlink_rd_en,
    input  desc_id_t   i_wlink_rd_addr,
    output desc_link_t o_wlink_rd_data,

    // Free-descriptor list
    input  logic     i_free_pop,
    input  logic     i_free_push,
    input  desc_id_t i_free_push_desc,
    output desc_id_t o_free_head,
    output logic     o_free_empty,

    // Timing queue entry
    input  logic      i_tq_rd_en,
    input  flow_id_t  i_tq_rd_flow,
    output tq_entry_t o_tq_rd_data,
    input  logic      i_tq_wr_en,
    input  flow_id_t  i_tq_wr_flow,
    input  tq_entry_t i_tq_wr_data,

    // Timing queue link
    input  logic     i_tql_rd_en,
    input  flow_id_t i_tql_rd_flow,
    output flow_id_t o_tql_rd_data,
    input  logic     i_tql_wr_en,
    input  flow_id_t i_tql_wr_flow,
    input  flow_id_t i_tql_wr_data,

    // Bucket first
    input  logic      i_first_rd_en,
    input  class_id_t i_first_rd_class,
    input  position_t i_first_rd_position,
    output flow_id_t  o_first_rd_data,
    input  logic      i_first_wr_en,
    input  class_id_t i_first_wr_class,
    input  position_t i_first_wr_position,
    input  flow_id_t  i_first_wr_data,

    // Bucket last and its walker copy, written together
    input  logic      i_last_rd_en,
    input  class_id_t i_last_rd_class,
    input  position_t i_last_rd_position,
    output flow_id_t  o_last_rd_data,
    input  logic      i_wlast_rd_en,
    input  class_id_t i_wlast_rd_class,
    input  position_t i_wlast_rd_position,
    output flow_id_t  o_wlast_rd_data,
    input  logic      i_last_wr_en,
    input  class_id_t i_last_wr_class,
    input  position_t i_last_wr_position,
    input  flow_id_t  i_last_wr_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned INIT_CYCLES = (NUM_FLOWS > NUM_CELLS) ? NUM_FLOWS : NUM_CELLS;
  localparam int unsigned SWEEP_W = $clog2(INIT_CYCLES);
  localparam int unsigned DESC_W = $clog2(NUM_CELLS);
  localparam int unsigned BUCKET_W = $clog2(BUCKETS_PER_ZONE);
  localparam int unsigned CLASS_IDX_W = $clog2(NUM_CLASSES);
  localparam int unsigned BUCKET_ADDR_W = CLASS_IDX_W + 1 + BUCKET_W;
  localparam int unsigned BUCKET_DEPTH = NUM_CLASSES * 2 * BUCKETS_PER_ZONE;
  localparam logic [SWEEP_W-1:0] LAST_SWEEP = SWEEP_W'(INIT_CYCLES - 1);
  localparam logic [DESC_W:0] ALL_FREE = (DESC_W + 1)'(NUM_CELLS);

  typedef logic [BUCKET_ADDR_W-1:0] bucket_addr_t;
  typedef logic [FLOW_IDX_W-1:0] flow_addr_t;
  typedef logic [DESC_W-1:0] desc_addr_t;

  typedef enum logic [1:0] {
    ACCESS_IDLE  = 2'd0,
    ACCESS_CHECK = 2'd1
  } access_e;

  logic                      sweeping;
  logic        [SWEEP_W-1:0] sweep_r;
  logic                      init_done_r;
  logic                      phase_r;
  logic                      phase_a;
  logic                      phase_b;

  access_e                   access_r;
  logic                      access_write_r;
  flow_addr_t                access_flow_r;
  flow_cfg_t                 access_cfg_r;
  logic                      clear_pending_r;
  flow_addr_t                clear_flow_r;
  logic                      clear_mask_r;
  logic                      refused;
  logic                      clear_needed;
  logic                      clear_write;

  logic                      cfg_rd_en;
  flow_addr_t                cfg_rd_addr;
  flow_cfg_t                 cfg_rd_data;
  logic                      cfg_wr_en;
  flow_addr_t                cfg_wr_addr;
  flow_cfg_t                 cfg_wr_data;

  logic                      state_rd_en;
  flow_addr_t                state_rd_addr;
  flow_state_t               state_rd_data;
  logic                      state_wr_en;
  flow_addr_t                state_wr_addr;
  flow_state_t               state_wr_data;

  logic                      link_wr_en;
  desc_addr_t                link_wr_addr;
  desc_link_t                link_wr_data;

  logic        [   DESC_W:0] free_count_r;
  desc_addr_t                free_head_r;
  desc_addr_t                free_tail_r;
  logic                      free_wr_en;
  desc_addr_t                free_wr_addr;
  desc_id_t                  free_wr_data;
  desc_id_t                  free_rd_data;

  // Bucket table address
  // Class IDs above the build's classes never reach the tables.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bucket_addr_t bucket_addr(input class_id_t class_id,
                                               input position_t position);
    return {class_id[CLASS_IDX_W-1:0], position.zone, position.bucket[BUCKET_W-1:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Sweep the tables, then alternate the slot phases
  assign sweeping = i_rst_n && !init_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r     <= '0;
      init_done_r <= 1'b0;
      phase_r     <= 1'b0;
    end else if (!init_done_r) begin
      sweep_r <= sweep_r + 1'b1;
      if (sweep_r == LAST_SWEEP) begin
        init_done_r <= 1'b1;
      end
    end else begin
      phase_r <= !phase_r;
    end
  end

  assign o_init_done = init_done_r;
  assign o_slot_phase = phase_r;
  assign phase_a = init_done_r && !phase_r;
  assign phase_b = init_done_r && phase_r;

  // Serve a flow-table access in a phase B without a lookup
  assign o_flow_req_ready = phase_b && i_flow_req_valid && (access_r == ACCESS_IDLE) &&
      !i_lookup_valid && !clear_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_r <= ACCESS_IDLE;
    end else if (o_flow_req_ready) begin
      access_r <= ACCESS_CHECK;
    end else begin
      access_r <= ACCESS_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_flow_req_ready) begin
      access_write_r <= i_flow_req_write;
      access_flow_r  <= i_flow_req_flow;
      access_cfg_r   <= i_flow_req_cfg;
    end
  end

  // Refuse a disable or class change of a busy flow
  assign refused = access_write_r && cfg_rd_data.enable && state_rd_data.busy &&
      (!access_cfg_r.enable || (access_cfg_r.class_id != cfg_rd_data.class_id));
  assign clear_needed = access_write_r && !refused && access_cfg_r.enable &&
      (!cfg_rd_data.enable || (access_cfg_r.class_id != cfg_rd_data.class_id));
  // Broadcast an accepted weight to the entries that hold the flow
  assign o_weight_valid = (access_r == ACCESS_CHECK) && access_write_r && !refused;
  assign o_weight_flow = flow_id_t'(access_flow_r);
  assign o_weight = access_cfg_r.weight;


  assign o_flow_rsp_valid = (access_r == ACCESS_CHECK);
  assign o_flow_rsp_refused = (access_r == ACCESS_CHECK) && refused;
  assign o_flow_rsp_cfg = cfg_rd_data;

  // Hold a previous-finish clear until the flow state port is free
  assign clear_write = clear_pending_r && !i_state_wr_en && !sweeping;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_pending_r <= 1'b0;
    end else if ((access_r == ACCESS_CHECK) && clear_needed) begin
      clear_pending_r <= 1'b1;
    end else if (clear_write ||
                 (i_state_wr_en && (FLOW_IDX_W'(i_state_wr_flow) == clear_flow_r))) begin
      clear_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if ((access_r == ACCESS_CHECK) && clear_needed) begin
      clear_flow_r <= access_flow_r;
    end
  end

  // Flow configuration table
  always_comb begin
    cfg_rd_en   = 1'b0;
    cfg_rd_addr = FLOW_IDX_W'(i_cfg_rd_flow);
    if (i_lookup_valid) begin
      cfg_rd_en   = 1'b1;
      cfg_rd_addr = i_lookup_flow;
    end else if (o_flow_req_ready) begin
      cfg_rd_en   = 1'b1;
      cfg_rd_addr = i_flow_req_flow;
    end else if (i_cfg_rd_en) begin
      cfg_rd_en = 1'b1;
    end
    cfg_wr_en   = sweeping && (32'(sweep_r) < NUM_FLOWS);
    cfg_wr_addr = FLOW_IDX_W'(sweep_r);
    cfg_wr_data = '0;
    if ((access_r == ACCESS_CHECK) && access_write_r && !refused) begin
      cfg_wr_en   = 1'b1;
      cfg_wr_addr = access_flow_r;
      cfg_wr_data = access_cfg_r;
    end
  end

  sqm_queue_mem_table #(
      .DEPTH(NUM_FLOWS),
      .WIDTH($bits(flow_cfg_t))
  ) u_cfg (
      .i_clk    (i_clk),
      .i_rd_en  (cfg_rd_en),
      .i_rd_addr(cfg_rd_addr),
      .o_rd_data(cfg_rd_data),
      .i_wr_en  (cfg_wr_en),
      .i_wr_addr(cfg_wr_addr),
      .i_wr_data(cfg_wr_data)
  );

  assign o_lookup_cfg  = cfg_rd_data;
  assign o_cfg_rd_data = cfg_rd_data;

  // Flow state table
  always_comb begin
    state_rd_en   = i_state_rd_en || o_flow_req_ready;
    state_rd_addr = o_flow_req_ready ? i_flow_req_flow : FLOW_IDX_W'(i_state_rd_flow);
    state_wr_en   = i_state_wr_en || clear_write;
    state_wr_addr = FLOW_IDX_W'(i_state_wr_flow);
    state_wr_data = i_state_wr_data;
    if (sweeping) begin
      state_wr_en   = (32'(sweep_r) < NUM_FLOWS);
      state_wr_addr = FLOW_IDX_W'(sweep_r);
      state_wr_data = '0;
    end else if (!i_state_wr_en) begin
      state_wr_addr = clear_flow_r;
      state_wr_data = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_rd_en) begin
      clear_mask_r <= clear_pending_r && (state_rd_addr == clear_flow_r);
    end
  end

  sqm_queue_mem_table #(
      .DEPTH(NUM_FLOWS),
      .WIDTH($bits(flow_state_t))
  ) u_state (
      .i_clk    (i_clk),
      .i_rd_en  (state_rd_en),
      .i_rd_addr(state_rd_addr),
      .o_rd_data(state_rd_data),
      .i_wr_en  (state_wr_en),
      .i_wr_addr(state_wr_addr),
      .i_wr_data(state_wr_data)
  );

  always_comb begin
    o_state_rd_data = state_rd_data;
    if (clear_mask_r) begin
      o_state_rd_data.prev_valid = 1'b0;
    end
  end

  // Descriptor table
  sqm_queue_mem_table #(
      .DEPTH(NUM_CELLS),
      .WIDTH($bits(desc_t))
  ) u_desc (
      .i_clk    (i_clk),
      .i_rd_en  (i_desc_rd_en),
      .i_rd_addr(DESC_W'(i_desc_rd_addr)),
      .o_rd_data(o_desc_rd_data),
      .i_wr_en  (i_desc_wr_en),
      .i_wr_addr(DESC_W'(i_desc_wr_addr)),
      .i_wr_data(i_desc_wr_data)
  );

  // Descriptor link table, cleared by the sweep
  assign link_wr_en   = sweeping ? (32'(sweep_r) < NUM_CELLS) : i_link_wr_en;
  assign link_wr_addr = sweeping ? DESC_W'(sweep_r) : DESC_W'(i_link_wr_addr);
  assign link_wr_data = sweeping ? '0 : i_link_wr_data;

  sqm_queue_mem_table #(
      .DEPTH(NUM_CELLS),
      .WIDTH($bits(desc_link_t))
  ) u_link (
      .i_clk    (i_clk),
      .i_rd_en  (i_link_rd_en),
      .i_rd_addr(DESC_W'(i_link_rd_addr)),
      .o_rd_data(o_link_rd_data),
      .i_wr_en  (link_wr_en),
      .i_wr_addr(link_wr_addr),
      .i_wr_data(link_wr_data)
  );

  sqm_queue_mem_table #(
      .DEPTH(NUM_CELLS),
      .WIDTH($bits(desc_link_t))
  ) u_wlink (
      .i_clk    (i_clk),
      .i_rd_en  (i_wlink_rd_en),
      .i_rd_addr(DESC_W'(i_wlink_rd_addr)),
      .o_rd_data(o_wlink_rd_data),
      .i_wr_en  (link_wr_en),
      .i_wr_addr(link_wr_addr),
      .i_wr_data(link_wr_data)
  );

  // Free-descriptor list, filled by the sweep
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_count_r <= '0;
      free_head_r  <= '0;
      free_tail_r  <= '0;
    end else if (sweeping) begin
      free_count_r <= ALL_FREE;
    end else begin
      free_count_r <= free_count_r + (DESC_W + 1)'(i_free_push) - (DESC_W + 1)'(i_free_pop);
      if (i_free_pop) begin
        free_head_r <= free_head_r + 1'b1;
      end
      if (i_free_push) begin
        free_tail_r <= free_tail_r + 1'b1;
      end
    end
  end

  assign free_wr_en   = sweeping ? (32'(sweep_r) < NUM_CELLS) : i_free_push;
  assign free_wr_addr = sweeping ? DESC_W'(sweep_r) : free_tail_r;
  assign free_wr_data = sweeping ? desc_id_t'(sweep_r) : i_free_push_desc;

  sqm_queue_mem_table #(
      .DEPTH(NUM_CELLS),
      .WIDTH(DESC_MAX_W)
  ) u_free (
      .i_clk    (i_clk),
      .i_rd_en  (phase_a),
      .i_rd_addr(free_head_r),
      .o_rd_data(free_rd_data),
      .i_wr_en  (free_wr_en),
      .i_wr_addr(free_wr_addr),
      .i_wr_data(free_wr_data)
  );

  assign o_free_head  = free_rd_data;
  assign o_free_empty = (free_count_r == '0);

  // Timing queue tables
  sqm_queue_mem_table #(
      .DEPTH(NUM_FLOWS),
      .WIDTH($bits(tq_entry_t))
  ) u_tq (
      .i_clk    (i_clk),
      .i_rd_en  (i_tq_rd_en),
      .i_rd_addr(FLOW_IDX_W'(i_tq_rd_flow)),
      .o_rd_data(o_tq_rd_data),
      .i_wr_en  (i_tq_wr_en),
      .i_wr_addr(FLOW_IDX_W'(i_tq_wr_flow)),
      .i_wr_data(i_tq_wr_data)
  );

  sqm_queue_mem_table #(
      .DEPTH(NUM_FLOWS),
      .WIDTH(FLOW_W)
  ) u_tql (
      .i_clk    (i_clk),
      .i_rd_en  (i_tql_rd_en),
      .i_rd_addr(FLOW_IDX_W'(i_tql_rd_flow)),
      .o_rd_data(o_tql_rd_data),
      .i_wr_en  (i_tql_wr_en),
      .i_wr_addr(FLOW_IDX_W'(i_tql_wr_flow)),
      .i_wr_data(i_tql_wr_data)
  );

  // Bucket tables
  sqm_queue_mem_table #(
      .DEPTH(BUCKET_DEPTH),
      .WIDTH(FLOW_W)
  ) u_first (
      .i_clk    (i_clk),
      .i_rd_en  (i_first_rd_en),
      .i_rd_addr(bucket_addr(i_first_rd_class, i_first_rd_position)),
      .o_rd_data(o_first_rd_data),
      .i_wr_en  (i_first_wr_en),
      .i_wr_addr(bucket_addr(i_first_wr_class, i_first_wr_position)),
      .i_wr_data(i_first_wr_data)
  );

  sqm_queue_mem_table #(
      .DEPTH(BUCKET_DEPTH),
      .WIDTH(FLOW_W)
  ) u_last (
      .i_clk    (i_clk),
      .i_rd_en  (i_last_rd_en),
      .i_rd_addr(bucket_addr(i_last_rd_class, i_last_rd_position)),
      .o_rd_data(o_last_rd_data),
      .i_wr_en  (i_last_wr_en),
      .i_wr_addr(bucket_addr(i_last_wr_class, i_last_wr_position)),
      .i_wr_data(i_last_wr_data)
  );

  sqm_queue_mem_table #(
      .DEPTH(BUCKET_DEPTH),
      .WIDTH(FLOW_W)
  ) u_wlast (
      .i_clk    (i_clk),
      .i_rd_en  (i_wlast_rd_en),
      .i_rd_addr(bucket_addr(i_wlast_rd_class, i_wlast_rd_position)),
      .o_rd_data(o_wlast_rd_data),
      .i_wr_en  (i_last_wr_en),
      .i_wr_addr(bucket_addr(i_last_wr_class, i_last_wr_position)),
      .i_wr_data(i_last_wr_data)
  );

`ifndef SYNTHESIS

  // Check the core leaves the tables alone during the sweep
  property p_quiet_sweep;
    @(posedge i_clk) disable iff (!i_rst_n)
    sweeping |-> !(i_state_wr_en || i_link_wr_en || i_free_push || i_free_pop);
  endproperty
  a_quiet_sweep :
  assert property (p_quiet_sweep);

  // Check the free list never underflows or overflows
  property p_free_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    !sweeping |-> (!(i_free_pop && !i_free_push && (free_count_r == '0)) &&
                   !(i_free_push && !i_free_pop && (free_count_r == ALL_FREE)));
  endproperty
  a_free_range :
  assert property (p_free_range);

  // Check one lookup and one walker read of the configuration per cycle
  property p_cfg_port;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_lookup_valid && i_cfg_rd_en);
  endproperty
  a_cfg_port :
  assert property (p_cfg_port);

  // Check flow state reads of the core only in phase A
  property p_state_port;
    @(posedge i_clk) disable iff (!i_rst_n) i_state_rd_en |-> phase_a;
  endproperty
  a_state_port :
  assert property (p_state_port);

`endif

endmodule

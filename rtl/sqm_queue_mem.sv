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
    output logic o_init_done_nxt,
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

    // Descriptors of the accessed flow still in the input queue
    output logic [FLOW_IDX_W-1:0] o_access_flow,
    input  logic                  i_access_waiting,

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
    input  flow_id_t  i_last_wr_data,

    // Flow list, two copies written together
    input  logic       i_list_rd_en  [2],
    input  flow_id_t   i_list_rd_flow[2],
    output flow_list_t o_list_rd_data[2],
    input  logic       i_list_wr_en,
    input  flow_id_t   i_list_wr_flow,
    input  flow_list_t i_list_wr_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned INIT_CYCLES = (NUM_FLOWS > NUM_CELLS) ? NUM_FLOWS : NUM_CELLS;
  localparam int unsigned SWEEP_W = $clog2(INIT_CYCLES);
  localparam int unsigned DESC_W = $clog2(NUM_CELLS);
  localparam int unsigned BUCKET_W = $clog2(BUCKETS_PER_ZONE);
  localparam int unsigned CLASS_IDX_W = $clog2(NUM_CLASSES);
  localparam int unsigned BUCKET_ADDR_W = CLASS_IDX_W + 1 + BUCKET_W + 1;
  localparam int unsigned BUCKET_DEPTH = NUM_CLASSES * 2 * BUCKETS_PER_ZONE * 2;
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
  logic                      access_check;
  logic                      access_write_r;
  flow_addr_t                access_flow_r;
  flow_cfg_t                 access_cfg_r;
  flow_cfg_t                 access_old_cfg;
  logic                      access_forward;
  logic                      access_holds;
  logic                      access_busy;
  logic                      refused;
  logic                      clear_needed;

  logic                      cfg_rd_en;
  flow_addr_t                cfg_rd_addr;
  flow_cfg_t                 cfg_rd_data;
  logic                      cfg_wr_en;
  flow_addr_t                cfg_wr_addr;
  flow_cfg_t                 cfg_wr_data;

  logic                      clear_wr_en;
  flow_addr_t                clear_wr_addr;
  logic                      clear_wr_data;
  logic                      clear_rd_data;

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

  // Bucket table address, one word per half of a bucket
  // Class IDs above the build's classes never reach the tables.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bucket_addr_t bucket_addr(input class_id_t class_id,
                                               input position_t position);
    return {class_id[CLASS_IDX_W-1:0], position.zone, position.bucket[BUCKET_W-1:0], position.half};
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
  assign o_init_done_nxt = i_rst_n && (init_done_r || (sweep_r == LAST_SWEEP));
  assign o_slot_phase = phase_r;
  assign phase_a = init_done_r && !phase_r;
  assign phase_b = init_done_r && phase_r;

  // Take a flow-table access in every phase B
  // The flow state port is free of core reads in phase B, and the
  // configuration has a copy of its own for APB, so an access never waits for
  // a lookup or a walker fetch.
  assign o_flow_req_ready = phase_b && i_flow_req_valid && (access_r == ACCESS_IDLE);
  assign access_check = (access_r == ACCESS_CHECK);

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

  // Take the flow state after the last slot
  // The phase-B read saw that slot's admission, and the removal that empties a
  // flow writes it in this phase A, so that write is merged here.
  assign access_forward = i_state_wr_en && (FLOW_IDX_W'(i_state_wr_flow) == access_flow_r);
  assign access_holds = access_forward ? i_state_wr_data.busy : state_rd_data.busy;

  // Refuse a disable or class change of a flow with packets or waiting descriptors
  assign o_access_flow = access_flow_r;
  assign access_busy = access_holds || i_access_waiting;
  assign refused = access_write_r && access_busy &&
      (!access_cfg_r.enable || (access_cfg_r.class_id != access_old_cfg.class_id));

  // Drop the previous finish of an idle flow that is enabled or changes class
  // A flow with packets needs no clear, because its last removal sets it again. A refused
  // write leaves the bit alone.
  assign clear_needed = access_write_r && !refused && !access_holds &&
      ((access_cfg_r.enable && !access_old_cfg.enable) ||
       (access_cfg_r.class_id != access_old_cfg.class_id));

  // Broadcast an accepted weight to the entries that hold the flow
  assign o_weight_valid = access_check && access_write_r && !refused;
  assign o_weight_flow = flow_id_t'(access_flow_r);
  assign o_weight = access_cfg_r.weight;

  assign o_flow_rsp_valid = access_check;
  assign o_flow_rsp_refused = access_check && refused;
  assign o_flow_rsp_cfg = access_old_cfg;

  // Flow configuration tables
  // Both copies take the same writes. The second is read by APB alone.
  always_comb begin
    cfg_rd_en   = i_lookup_valid || i_cfg_rd_en;
    cfg_rd_addr = i_lookup_valid ? i_lookup_flow : FLOW_IDX_W'(i_cfg_rd_flow);
    cfg_wr_en   = sweeping && (32'(sweep_r) < NUM_FLOWS);
    cfg_wr_addr = FLOW_IDX_W'(sweep_r);
    cfg_wr_data = '0;
    if (access_check && access_write_r && !refused) begin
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

  sqm_queue_mem_table #(
      .DEPTH(NUM_FLOWS),
      .WIDTH($bits(flow_cfg_t))
  ) u_cfg_apb (
      .i_clk    (i_clk),
      .i_rd_en  (o_flow_req_ready),
      .i_rd_addr(i_flow_req_flow),
      .o_rd_data(access_old_cfg),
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
    state_wr_en   = i_state_wr_en;
    state_wr_addr = FLOW_IDX_W'(i_state_wr_flow);
    state_wr_data = i_state_wr_data;
    if (sweeping) begin
      state_wr_en   = (32'(sweep_r) < NUM_FLOWS);
      state_wr_addr = FLOW_IDX_W'(sweep_r);
      state_wr_data = '0;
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

  // Previous-finish clear table
  // APB sets a flow's bit in phase A, and the admission that writes the flow
  // state in phase B takes the masked previous finish and clears the bit.
  always_comb begin
    clear_wr_en   = sweeping && (32'(sweep_r) < NUM_FLOWS);
    clear_wr_addr = FLOW_IDX_W'(sweep_r);
    clear_wr_data = 1'b0;
    if (access_check && clear_needed) begin
      clear_wr_en   = 1'b1;
      clear_wr_addr = access_flow_r;
      clear_wr_data = 1'b1;
    end else if (phase_b && i_state_wr_en) begin
      clear_wr_en   = 1'b1;
      clear_wr_addr = FLOW_IDX_W'(i_state_wr_flow);
    end
  end

  sqm_queue_mem_table #(
      .DEPTH(NUM_FLOWS),
      .WIDTH(1)
  ) u_clear (
      .i_clk    (i_clk),
      .i_rd_en  (i_state_rd_en),
      .i_rd_addr(FLOW_IDX_W'(i_state_rd_flow)),
      .o_rd_data(clear_rd_data),
      .i_wr_en  (clear_wr_en),
      .i_wr_addr(clear_wr_addr),
      .i_wr_data(clear_wr_data)
  );

  always_comb begin
    o_state_rd_data = state_rd_data;
    if (clear_rd_data) begin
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

  // Flow list copies, cleared by the sweep
  logic       list_wr_en;
  flow_addr_t list_wr_addr;
  flow_list_t list_wr_data;

  always_comb begin
    list_wr_en   = i_list_wr_en;
    list_wr_addr = FLOW_IDX_W'(i_list_wr_flow);
    list_wr_data = i_list_wr_data;
    if (sweeping) begin
      list_wr_en   = (32'(sweep_r) < NUM_FLOWS);
      list_wr_addr = FLOW_IDX_W'(sweep_r);
      list_wr_data = '0;
    end
  end

  for (genvar copy = 0; copy < 2; copy++) begin : g_list
    flow_list_t list_rd_data;
    logic       list_beyond_r;

    sqm_queue_mem_table #(
        .DEPTH(NUM_FLOWS),
        .WIDTH($bits(flow_list_t))
    ) u_list (
        .i_clk    (i_clk),
        .i_rd_en  (i_list_rd_en[copy]),
        .i_rd_addr(FLOW_IDX_W'(i_list_rd_flow[copy])),
        .o_rd_data(list_rd_data),
        .i_wr_en  (list_wr_en),
        .i_wr_addr(list_wr_addr),
        .i_wr_data(list_wr_data)
    );

    // Give no list for a flow number past the build's flows
    // Bucket last is never initialized, so a list that was never used can name
    // such a flow, and its low bits would alias a real one.
    always_ff @(posedge i_clk) begin
      if (i_list_rd_en[copy]) begin
        list_beyond_r <= (32'(i_list_rd_flow[copy]) >= NUM_FLOWS);
      end
    end

    assign o_list_rd_data[copy] = list_beyond_r ? '0 : list_rd_data;
  end

`ifndef SYNTHESIS

  // Check the end of the sweep is announced a cycle ahead
  property p_init_done_nxt;
    @(posedge i_clk) disable iff (!i_rst_n) init_done_r == $past(
        o_init_done_nxt
    );
  endproperty
  a_init_done_nxt :
  assert property (p_init_done_nxt);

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

  // Check a flow-table request is taken in the first phase B it is raised in
  property p_access_taken;
    @(posedge i_clk) disable iff (!i_rst_n) (i_flow_req_valid && phase_b) |-> o_flow_req_ready;
  endproperty
  a_access_taken :
  assert property (p_access_taken);

  // Check the access check falls in phase A, away from the admission's clear writes
  property p_access_phase;
    @(posedge i_clk) disable iff (!i_rst_n) access_check |-> phase_a;
  endproperty
  a_access_phase :
  assert property (p_access_phase);

  // Check the only state write of the check cycle is a removal's idle write
  property p_access_forward;
    @(posedge i_clk) disable iff (!i_rst_n)
    (access_check && i_state_wr_en) |-> !i_state_wr_data.busy;
  endproperty
  a_access_forward :
  assert property (p_access_forward);

  // Check a phase B state write is of the flow read in the phase A before
  property p_state_write_follows_read;
    @(posedge i_clk) disable iff (!i_rst_n) (phase_b && i_state_wr_en) |-> ($past(
        i_state_rd_en
    ) && (i_state_wr_flow == $past(
        i_state_rd_flow
    )));
  endproperty
  a_state_write_follows_read :
  assert property (p_state_write_follows_read);

`endif

endmodule

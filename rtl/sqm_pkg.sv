// Slushy-QM shared types

package sqm_pkg;

  // Port field widths, fixed for every build
  localparam int unsigned FLOW_W = 14;
  localparam int unsigned LEN_W = 14;
  localparam int unsigned HANDLE_W = 20;
  localparam int unsigned CLASS_W = 3;
  localparam int unsigned REASON_W = 3;

  // Datapath widths
  localparam int unsigned CELLS_W = 6;
  localparam int unsigned OCC_W = 15;
  localparam int unsigned DUE_W = 32;
  localparam int unsigned FIN_W = 48;
  localparam int unsigned WEIGHT_W = 25;
  localparam int unsigned PRODUCT_W = LEN_W + WEIGHT_W;
  localparam int unsigned EPOCH_W = 16;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned BOUND_W = 30;
  localparam int unsigned KEY_W = 31;
  localparam int unsigned RATIO_W = 16;
  localparam int unsigned LW_W = 32;
  localparam int unsigned CNT_W = 32;
  localparam int unsigned METER_W = 24;
  localparam int unsigned DEFICIT_W = 28;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned APB_ADDR_W = 18;
  localparam int unsigned APB_DATA_W = 32;

  // Limits of the class and packet space
  localparam int unsigned MAX_CLASSES = 8;
  localparam int unsigned MIN_LENGTH = 64;
  localparam int unsigned MAX_LENGTH = 9216;
  localparam int unsigned CELL_BYTES = 256;
  localparam int unsigned JUMBO_CELLS = 36;
  localparam int unsigned FULL_MARGIN = 2 * JUMBO_CELLS;

  // Fixed latencies and depths
  localparam int unsigned ENQ_LATENCY = 6;
  localparam int unsigned CREDIT_LATENCY = 2;
  localparam int unsigned TX_DEPTH = 8;
  localparam int unsigned DISC_DEPTH = 8;
  localparam int unsigned IN_DEPTH = 8;
  localparam int unsigned INTERVAL_SLOTS = 32768;
  localparam int unsigned LW_LOAD_DELAY = 32;

  // Fixed-point constants of the discard counter
  localparam logic [LW_W-1:0] LW_ONE = 32'h0001_0000;
  localparam logic [LW_W-1:0] LW_MAX = 32'h7FFF_FFFF;
  localparam logic [KEY_W-1:0] KEY_MAX = {1'b0, {(KEY_W - 1) {1'b1}}};
  localparam logic [KEY_W-1:0] KEY_MIN = {1'b1, {(KEY_W - 1) {1'b0}}};

  typedef logic [FLOW_W-1:0] flow_id_t;
  typedef logic [LEN_W-1:0] length_t;
  typedef logic [HANDLE_W-1:0] handle_t;
  typedef logic [CLASS_W-1:0] class_id_t;
  typedef logic [CELLS_W-1:0] cells_t;
  typedef logic [DUE_W-1:0] due_t;
  typedef logic [FIN_W-1:0] finish_t;
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [PRODUCT_W-1:0] product_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [SHIFT_W-1:0] shift_t;
  typedef logic signed [KEY_W-1:0] key_t;

  typedef enum logic [REASON_W-1:0] {
    REASON_PUSHOUT_FULL      = 3'd0,
    REASON_PUSHOUT_THRESHOLD = 3'd1,
    REASON_UNKNOWN_FLOW      = 3'd2,
    REASON_DISABLED_FLOW     = 3'd3,
    REASON_BAD_LENGTH        = 3'd4
  } reason_e;

  // Flow table entry
  typedef struct packed {
    logic      enable;
    class_id_t class_id;
    weight_t   weight;
  } flow_cfg_t;

  // Per-class configuration
  typedef struct packed {
    logic [BOUND_W-1:0] delay_bound;
    shift_t             bucket_shift;
  } class_cfg_t;

  // Descriptor at the head of the input queue
  typedef struct packed {
    logic           valid;
    logic           invalid;
    reason_e        reason;
    flow_id_t flow;
    class_id_t      class_id;
    length_t        length;
    cells_t         cells;
    handle_t        handle;
    due_t           due;
    weight_t        weight;
  } adm_cand_t;

  // Output descriptor of the transmit and discard streams
  typedef struct packed {
    handle_t handle;
    length_t length;
    flow_id_t flow;
    class_id_t class_id;
    reason_e reason;
  } out_desc_t;

  // Output descriptor of the transmit stream
  typedef struct packed {
    handle_t handle;
    length_t length;
    flow_id_t flow;
    class_id_t class_id;
  } tx_desc_t;

  // Per-slot events for the counters
  typedef struct packed {
    logic      admit;
    class_id_t admit_class;
    logic      depart;
    class_id_t depart_class;
    logic      pushout;
    class_id_t pushout_class;
    logic      invalid;
    class_id_t invalid_class;
    reason_e   invalid_reason;
  } slot_events_t;

  // Cells of a packet length
  function automatic cells_t length_cells(input length_t length);
    logic [LEN_W-1:0] rounded;
    rounded = length + length_t'(CELL_BYTES - 1);
    return cells_t'(rounded >> 8);
  endfunction

  // Register map
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 18'h0_0000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 18'h0_0004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 18'h0_0008;
  localparam logic [APB_ADDR_W-1:0] ADDR_PARAMS = 18'h0_000C;
  localparam logic [APB_ADDR_W-1:0] ADDR_THRESHOLD = 18'h0_0010;
  localparam logic [APB_ADDR_W-1:0] ADDR_TARGET_RATIO = 18'h0_0014;
  localparam logic [APB_ADDR_W-1:0] ADDR_CYCLE = 18'h0_0018;
  localparam logic [APB_ADDR_W-1:0] ADDR_OCCUPANCY = 18'h0_001C;
  localparam logic [APB_ADDR_W-1:0] ADDR_HIGH_CELLS = 18'h0_0020;
  localparam logic [APB_ADDR_W-1:0] ADDR_DISCARD_COUNT = 18'h0_0024;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOSS_WEIGHT = 18'h0_0028;
  localparam logic [APB_ADDR_W-1:0] ADDR_METER_BASE = 18'h0_0040;
  localparam logic [APB_ADDR_W-1:0] ADDR_DEFICIT_BASE = 18'h0_0060;
  localparam logic [APB_ADDR_W-1:0] ADDR_CLASS_CFG_BASE = 18'h0_0080;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTER_BASE = 18'h0_0100;
  localparam logic [APB_ADDR_W-1:0] ADDR_DISCARD_UNKNOWN = 18'h0_0300;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLOW_BASE = 18'h1_0000;
  localparam logic [31:0] BLOCK_ID = 32'h5351_4D01;

endpackage

// Calendar unit testbench

module tb_calendar
  import sqm_pkg::*;
#(
    parameter int unsigned NUM_CLASSES      = 8,
    parameter int unsigned BUCKETS_PER_ZONE = 4096
);

  localparam int unsigned BUCKET_W = $clog2(BUCKETS_PER_ZONE);
  localparam int unsigned SEARCH_TAG_W = 8;
  localparam int unsigned ZONE_POSITIONS = 2 * BUCKETS_PER_ZONE;
  localparam int unsigned ORDER_W = 2 * ZONE_POSITIONS;
  localparam int unsigned PHASE_CYCLES = 1500;

  typedef bit [ORDER_W-1:0] order_t;
  typedef bit [BUCKET_W-1:0] bucket_t;

  typedef struct {
    bit          valid;
    int unsigned class_id;
    bit          cur_zone;
    bit          start_zone;
    bucket_t     start_bucket;
    bit          start_half;
    bit [7:0]    tag;
    order_t      issue_bits;
    order_t      flight_bits;
    bit          issue_clear;
    int unsigned issue_clear_pos;
    bit          flight_clear;
    int unsigned flight_clear_pos;
    order_t      cleared_other;
  } search_t;

  // Start position kinds
  typedef enum int unsigned {
    START_ZERO,
    START_GROUP_END,
    START_BLOCK_END,
    START_ZONE_END,
    START_RANDOM,
    START_NEAR_SET,
    NUM_START_KINDS
  } start_kind_e;

  // Result kinds
  typedef enum int unsigned {
    HIT_AT_START,
    HIT_SAME_GROUP,
    HIT_SAME_BLOCK,
    HIT_LATER_BLOCK,
    HIT_OTHER_ZONE,
    HIT_FROM_FLIGHT,
    MISS_EMPTY_CLASS,
    MISS_NONEMPTY_CLASS,
    MISS_START_OTHER_ZONE,
    NUM_HIT_KINDS
  } hit_kind_e;

  // Clears of the bucket that a search returns
  typedef enum int unsigned {
    RACE_AT_ISSUE,
    RACE_IN_FLIGHT,
    NUM_RACE_KINDS
  } race_kind_e;

  // Operations on the two halves of a bucket
  typedef enum int unsigned {
    HALF_SET_LOWER,
    HALF_SET_UPPER,
    HALF_CLEAR_LOWER,
    HALF_CLEAR_UPPER,
    HALF_CLEAR_KEEPS_OTHER,
    HALF_START_UPPER,
    HALF_START_UPPER_SKIPS_LOWER,
    HALF_HIT_UPPER,
    HALF_HIT_LOWER_BEFORE_UPPER,
    HALF_HIT_AFTER_OTHER_CLEARED,
    NUM_HALF_KINDS
  } half_kind_e;

  // Occupancy of the two zones at a search
  typedef enum int unsigned {
    ZONES_BOTH_EMPTY,
    ZONES_START_EMPTY,
    ZONES_OTHER_EMPTY,
    ZONES_BOTH_SET,
    NUM_ZONE_KINDS
  } zone_kind_e;

  // Stimulus phases
  typedef enum int unsigned {
    PHASE_FILL,
    PHASE_SPARSE,
    PHASE_ONE_ZONE,
    PHASE_DRAIN,
    PHASE_CLUSTER,
    PHASE_HALVES,
    NUM_PHASES
  } phase_e;

  logic                         clk;
  logic                         rst_n;
  logic                         set_valid           [2];
  class_id_t                    set_class           [2];
  logic                         set_zone            [2];
  logic      [    BUCKET_W-1:0] set_bucket          [2];
  logic                         set_half            [2];
  logic                         clear_valid;
  class_id_t                    clear_class;
  logic                         clear_zone;
  logic      [    BUCKET_W-1:0] clear_bucket;
  logic                         clear_half;
  logic                         search_valid;
  class_id_t                    search_class;
  logic                         search_cur_zone;
  logic                         search_start_zone;
  logic      [    BUCKET_W-1:0] search_start_bucket;
  logic                         search_start_half;
  logic      [SEARCH_TAG_W-1:0] search_tag;
  logic                         result_valid;
  logic                         result_found;
  logic                         result_zone;
  logic      [    BUCKET_W-1:0] result_bucket;
  logic                         result_half;
  logic      [SEARCH_TAG_W-1:0] result_tag;
  logic      [ NUM_CLASSES-1:0] nonempty;

  sqm_calendar #(
      .NUM_CLASSES     (NUM_CLASSES),
      .BUCKETS_PER_ZONE(BUCKETS_PER_ZONE),
      .SEARCH_TAG_W    (SEARCH_TAG_W)
  ) u_calendar (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_set_valid          (set_valid),
      .i_set_class          (set_class),
      .i_set_zone           (set_zone),
      .i_set_bucket         (set_bucket),
      .i_set_half           (set_half),
      .i_clear_valid        (clear_valid),
      .i_clear_class        (clear_class),
      .i_clear_zone         (clear_zone),
      .i_clear_bucket       (clear_bucket),
      .i_clear_half         (clear_half),
      .i_search_valid       (search_valid),
      .i_search_class       (search_class),
      .i_search_cur_zone    (search_cur_zone),
      .i_search_start_zone  (search_start_zone),
      .i_search_start_bucket(search_start_bucket),
      .i_search_start_half  (search_start_half),
      .i_search_tag         (search_tag),
      .o_result_valid       (result_valid),
      .o_result_found       (result_found),
      .o_result_zone        (result_zone),
      .o_result_bucket      (result_bucket),
      .o_result_half        (result_half),
      .o_result_tag         (result_tag),
      .o_nonempty           (nonempty)
  );

  // Reference state: one bit per (class, zone * 2B + 2 * bucket + half)
  order_t      model_bits     [    NUM_CLASSES];
  order_t      cleared_bits   [    NUM_CLASSES];
  search_t     pending        [              $];
  int unsigned cycle;
  int unsigned passed;
  int unsigned failed;
  int unsigned start_seen     [NUM_START_KINDS];
  int unsigned hit_seen       [  NUM_HIT_KINDS];
  int unsigned zone_seen      [ NUM_ZONE_KINDS];
  int unsigned race_seen      [ NUM_RACE_KINDS];
  int unsigned half_seen      [ NUM_HALF_KINDS];
  int unsigned race_state;
  int unsigned hot_class;
  bit          hot_zone;
  phase_e      phase;
  int unsigned recent_class   [              $];
  bit          recent_zone    [              $];
  bucket_t     recent_bucket  [              $];
  bit          recent_half    [              $];
  bucket_t     hot_bucket;
  int unsigned resets_done;
  int unsigned clears_dropped;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Count a check
  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("ERROR cycle %0d: %s", cycle, what);
      end
    end
  endtask

  function automatic int unsigned abs_index(input bit zone, input bucket_t bucket, input bit half);
    return int'(zone) * ZONE_POSITIONS + 2 * int'(bucket) + int'(half);
  endfunction

  function automatic int unsigned order_index(input bit cur_zone, input bit zone,
                                              input bucket_t bucket, input bit half);
    return abs_index(zone != cur_zone, bucket, half);
  endfunction

  // Split an order index into zone, bucket and half
  task automatic split_index(input int unsigned index, input bit cur_zone, output bit zone,
                             output bucket_t bucket, output bit half);
    zone   = (index >= ZONE_POSITIONS) ? !cur_zone : cur_zone;
    bucket = bucket_t'((index % ZONE_POSITIONS) / 2);
    half   = 1'(index % 2);
  endtask

  // Zone order of a class bitmap for a current zone
  function automatic order_t zone_order(input order_t bits, input bit cur_zone);
    if (!cur_zone) begin
      return bits;
    end
    return {bits[ZONE_POSITIONS-1:0], bits[ORDER_W-1:ZONE_POSITIONS]};
  endfunction

  // Sets on the ports of one class in zone order
  function automatic order_t port_sets(input int unsigned class_id, input bit cur_zone);
    order_t bits;
    bits = '0;
    for (int s = 0; s < 2; s++) begin
      if (set_valid[s] && (int'(set_class[s]) == class_id)) begin
        bits[order_index(cur_zone, set_zone[s], set_bucket[s], set_half[s])] = 1'b1;
      end
    end
    return bits;
  endfunction

  // Scan for the first set position at or after the start
  function automatic bit first_from(input order_t bits, input int unsigned start_pos,
                                    output int unsigned first_pos);
    first_pos = 0;
    for (int unsigned p = start_pos; p < ORDER_W; p++) begin
      if (bits[p]) begin
        first_pos = p;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int unsigned start_of(input search_t search);
    return order_index(search.cur_zone, search.start_zone, search.start_bucket, search.start_half);
  endfunction

  // Aim the clear at the bucket that a search returns if nothing changes
  task automatic race_clear(input search_t search, input order_t bits);
    int unsigned first_pos;
    if (first_from(bits, start_of(search), first_pos)) begin
      clear_valid = 1'b1;
      clear_class = class_id_t'(search.class_id);
      split_index(first_pos, search.cur_zone, clear_zone, clear_bucket, clear_half);
    end
  endtask

  function automatic bucket_t random_bucket();
    return bucket_t'($urandom);
  endfunction

  // Pick a bucket half for a set or clear in the current phase
  task automatic pick_target(output int unsigned class_id, output bit zone, output bucket_t bucket,
                             output bit half);
    int unsigned roll;
    roll = $urandom_range(0, 99);
    class_id = (roll < 70) ? hot_class : $urandom_range(0, NUM_CLASSES - 1);
    zone = (phase == PHASE_ONE_ZONE) ? hot_zone : 1'($urandom);
    half = 1'($urandom);
    case (phase)
      PHASE_CLUSTER: bucket = bucket_t'(($urandom_range(0, 3) * 256) + $urandom_range(0, 40));
      PHASE_HALVES: begin
        class_id = (roll < 90) ? hot_class : class_id;
        zone     = (roll < 80) ? hot_zone : zone;
        bucket   = hot_bucket + bucket_t'($urandom_range(0, 2));
      end
      PHASE_SPARSE, PHASE_ONE_ZONE: bucket = random_bucket();
      default: begin
        if ((roll % 4) == 0) begin
          bucket = bucket_t'(BUCKETS_PER_ZONE - 1 - $urandom_range(0, 3));
        end else if ((roll % 4) == 1) begin
          bucket = bucket_t'($urandom_range(0, 3));
        end else begin
          bucket = random_bucket();
        end
      end
    endcase
  endtask

  // Pick a start position of a given kind
  task automatic pick_start(input int unsigned kind, output bit zone, output bucket_t bucket,
                            output bit half);
    zone = 1'($urandom);
    half = 1'($urandom);
    case (kind)
      START_ZERO: bucket = '0;
      START_GROUP_END: bucket = bucket_t'({$urandom} | 32'hF);
      START_BLOCK_END: bucket = bucket_t'({$urandom} | 32'hFF);
      START_ZONE_END: bucket = '1;
      START_NEAR_SET: begin
        if (recent_class.size() > 0) begin
          int unsigned pick;
          pick   = $urandom_range(0, recent_class.size() - 1);
          zone   = recent_zone[pick];
          bucket = recent_bucket[pick] + bucket_t'($urandom_range(0, 4)) - bucket_t'(2);
          half   = ($urandom_range(0, 1) == 0) ? recent_half[pick] : half;
        end else begin
          bucket = random_bucket();
        end
      end
      default: bucket = random_bucket();
    endcase
    if ((phase == PHASE_HALVES) && ($urandom_range(0, 3) != 0)) begin
      bucket = hot_bucket + bucket_t'($urandom_range(0, 2));
    end
  endtask

  // Draw from a generator of its own, so that the races leave the other
  // stimulus as it was without them
  function automatic int unsigned race_random();
    race_state ^= race_state << 13;
    race_state ^= race_state >> 17;
    race_state ^= race_state << 5;
    return race_state;
  endfunction

  // Drive one cycle of random operations
  task automatic drive_cycle();
    int unsigned race_roll;
    int unsigned set_rate;
    int unsigned clear_rate;
    int unsigned class_id;
    bit          zone;
    bucket_t     bucket;
    bit          half;
    case (phase)
      PHASE_FILL: begin
        set_rate   = 60;
        clear_rate = 15;
      end
      PHASE_DRAIN: begin
        set_rate   = 2;
        clear_rate = 95;
      end
      PHASE_CLUSTER, PHASE_HALVES: begin
        set_rate   = 40;
        clear_rate = 40;
      end
      default: begin
        set_rate   = 8;
        clear_rate = 10;
      end
    endcase

    for (int i = 0; i < 2; i++) begin
      pick_target(class_id, zone, bucket, half);
      set_valid[i]  = ($urandom_range(0, 99) < set_rate);
      set_class[i]  = class_id_t'(class_id);
      set_zone[i]   = zone;
      set_bucket[i] = bucket;
      set_half[i]   = half;
    end
    if ($urandom_range(0, 7) == 0) begin
      set_class[1]  = set_class[0];
      set_zone[1]   = set_zone[0];
      set_bucket[1] = set_bucket[0];
      set_half[1]   = ($urandom_range(0, 1) == 0) ? set_half[0] : !set_half[0];
    end

    clear_valid = ($urandom_range(0, 99) < clear_rate);
    if ((recent_class.size() > 0) && ($urandom_range(0, 3) != 0)) begin
      clear_class  = class_id_t'(recent_class.pop_front());
      clear_zone   = recent_zone.pop_front();
      clear_bucket = recent_bucket.pop_front();
      clear_half   = recent_half.pop_front();
    end else begin
      pick_target(class_id, zone, bucket, half);
      clear_class  = class_id_t'(class_id);
      clear_zone   = zone;
      clear_bucket = bucket;
      clear_half   = half;
    end
    if ($urandom_range(0, 15) == 0) begin
      clear_class  = set_class[0];
      clear_zone   = set_zone[0];
      clear_bucket = set_bucket[0];
      clear_half   = ($urandom_range(0, 1) == 0) ? set_half[0] : !set_half[0];
    end

    search_valid = ($urandom_range(0, 9) != 0);
    class_id = ($urandom_range(0, 3) != 0) ? hot_class : $urandom_range(0, NUM_CLASSES - 1);
    search_class = class_id_t'(class_id);
    search_cur_zone = ($urandom_range(0, 3) != 0) ? hot_zone : 1'($urandom);
    search_tag = SEARCH_TAG_W'($urandom);
    begin
      int unsigned kind;
      kind = $urandom_range(0, NUM_START_KINDS - 1);
      pick_start(kind, zone, bucket, half);
      if ($urandom_range(0, 9) < 7) begin
        zone = search_cur_zone;
      end
      search_start_zone   = zone;
      search_start_bucket = bucket;
      search_start_half   = half;
      if (search_valid) begin
        start_seen[kind]++;
      end
    end

    // Aim some in-flight sets just past the start of this search
    if (search_valid && ($urandom_range(0, 5) == 0)) begin
      set_valid[0]  = 1'b1;
      set_class[0]  = search_class;
      set_zone[0]   = search_start_zone;
      set_bucket[0] = search_start_bucket + bucket_t'($urandom_range(0, 20));
      set_half[0]   = 1'($urandom);
    end

    // Aim some clears at the buckets that the searches are about to find
    if (search_valid && ($urandom_range(0, 7) == 0)) begin
      clear_valid  = 1'b1;
      clear_class  = search_class;
      clear_zone   = ($urandom_range(0, 1) == 0) ? search_start_zone : !search_start_zone;
      clear_bucket = search_start_bucket + bucket_t'($urandom_range(0, 40));
      clear_half   = 1'($urandom);
    end else if ((pending.size() > 0) && ($urandom_range(0, 7) == 0)) begin
      clear_valid  = 1'b1;
      clear_class  = class_id_t'(pending[pending.size()-1].class_id);
      clear_zone   = pending[pending.size()-1].start_zone;
      clear_bucket = pending[pending.size()-1].start_bucket + bucket_t'($urandom_range(0, 40));
      clear_half   = 1'($urandom);
    end

    if ((pending.size() > 0) && ($urandom_range(0, 5) == 0)) begin
      set_valid[1]  = 1'b1;
      set_class[1]  = class_id_t'(pending[pending.size()-1].class_id);
      set_zone[1]   = pending[pending.size()-1].start_zone;
      set_bucket[1] = pending[pending.size()-1].start_bucket + bucket_t'($urandom_range(0, 20));
      set_half[1]   = 1'($urandom);
    end

    // Race a clear against the result of the new search or of the one in flight
    race_roll = race_random() % 10;
    if (search_valid && (race_roll == 0)) begin
      search_t search;
      order_t  bits;
      search.class_id = int'(search_class);
      search.cur_zone = search_cur_zone;
      search.start_zone = search_start_zone;
      search.start_bucket = search_start_bucket;
      search.start_half = search_start_half;
      bits = zone_order(model_bits[search.class_id], search.cur_zone);
      race_clear(search, bits | port_sets(search.class_id, search.cur_zone));
    end else if ((pending.size() > 0) && (race_roll == 1)) begin
      search_t search;
      search = pending[pending.size()-1];
      if (search.valid) begin
        race_clear(search, search.issue_bits | search.flight_bits | port_sets(
                   search.class_id, search.cur_zone));
      end
    end

    // Clear only a set half, as the walker does
    if (clear_valid && !model_bits[int'(clear_class)][abs_index(
            clear_zone, clear_bucket, clear_half
        )]) begin
      clear_valid = 1'b0;
      clears_dropped++;
    end
  endtask

  // Scan the model for the expected result
  task automatic check_result(input search_t search);
    order_t      bits;
    int unsigned start_pos;
    int unsigned first_pos;
    bit          found;
    hit_kind_e   kind;
    string       text;
    bits = search.issue_bits | search.flight_bits;
    start_pos = start_of(search);
    found = first_from(bits, start_pos, first_pos);

    // Count the half cases of the search
    if (search.start_half) begin
      half_seen[HALF_START_UPPER]++;
      if (bits[start_pos-1]) begin
        half_seen[HALF_START_UPPER_SKIPS_LOWER]++;
      end
    end

    if (found) begin
      bit      zone;
      bucket_t bucket;
      bit      half;
      split_index(first_pos, search.cur_zone, zone, bucket, half);
      $sformat(text, {"search class %0d cz %0d start %0d/%0d/%0d: expected %0d/%0d/%0d, ",
                      "seen found %0d %0d/%0d/%0d"}, search.class_id, search.cur_zone,
               search.start_zone, search.start_bucket, search.start_half, zone, bucket, half,
               result_found, result_zone, result_bucket, result_half);
      check(
          result_found && (result_zone == zone) && (result_bucket == bucket) &&
                (result_half == half),
          text);
      if (!search.issue_bits[first_pos]) begin
        kind = HIT_FROM_FLIGHT;
      end else if (first_pos == start_pos) begin
        kind = HIT_AT_START;
      end else if ((first_pos / 32) == (start_pos / 32)) begin
        kind = HIT_SAME_GROUP;
      end else if ((first_pos / 512) == (start_pos / 512)) begin
        kind = HIT_SAME_BLOCK;
      end else if ((first_pos / ZONE_POSITIONS) == (start_pos / ZONE_POSITIONS)) begin
        kind = HIT_LATER_BLOCK;
      end else begin
        kind = HIT_OTHER_ZONE;
      end
      if (half) begin
        half_seen[HALF_HIT_UPPER]++;
      end else if (bits[first_pos+1]) begin
        half_seen[HALF_HIT_LOWER_BEFORE_UPPER]++;
      end
      if (search.cleared_other[first_pos]) begin
        half_seen[HALF_HIT_AFTER_OTHER_CLEARED]++;
      end
      if (search.issue_clear && (search.issue_clear_pos == first_pos)) begin
        race_seen[RACE_AT_ISSUE]++;
      end
      if (search.flight_clear && (search.flight_clear_pos == first_pos)) begin
        race_seen[RACE_IN_FLIGHT]++;
      end
    end else begin
      $sformat(
          text,
          "search class %0d cz %0d start %0d/%0d/%0d: expected none, seen found %0d %0d/%0d/%0d",
          search.class_id, search.cur_zone, search.start_zone, search.start_bucket,
          search.start_half, result_found, result_zone, result_bucket, result_half);
      check(!result_found, text);
      if (bits == '0) begin
        kind = MISS_EMPTY_CLASS;
      end else if (start_pos >= ZONE_POSITIONS) begin
        kind = MISS_START_OTHER_ZONE;
      end else begin
        kind = MISS_NONEMPTY_CLASS;
      end
    end
    check(result_tag == search.tag, "result tag");
    hit_seen[kind]++;

    // Count the zone occupancy seen from the start zone
    begin
      bit start_set;
      bit other_set;
      start_set = (search.start_zone == search.cur_zone) ?
          (bits[ZONE_POSITIONS-1:0] != '0) : (bits[ORDER_W-1:ZONE_POSITIONS] != '0);
      other_set = (search.start_zone == search.cur_zone) ?
          (bits[ORDER_W-1:ZONE_POSITIONS] != '0) : (bits[ZONE_POSITIONS-1:0] != '0);
      zone_seen[{start_set, other_set}]++;
    end
  endtask

  // Compare outputs with the model before this cycle's operations
  task automatic check_outputs();
    bit expect_result;
    expect_result = (pending.size() == 2) && pending[0].valid;
    check(result_valid == expect_result, "result valid");
    if (expect_result && result_valid) begin
      check_result(pending[0]);
    end
    if (pending.size() == 2) begin
      void'(pending.pop_front());
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      check(nonempty[c] == (model_bits[c] != '0), "nonempty");
    end
  endtask

  // Record the search and the sets in flight, then apply the operations
  task automatic advance_model(input bit in_reset);
    search_t search;
    for (int i = 0; i < pending.size(); i++) begin
      for (int s = 0; s < 2; s++) begin
        if (set_valid[s] && (int'(set_class[s]) == pending[i].class_id)) begin
          pending[i].flight_bits[
              order_index(pending[i].cur_zone, set_zone[s], set_bucket[s], set_half[s])] = 1'b1;
        end
      end
      if (clear_valid && (int'(clear_class) == pending[i].class_id)) begin
        pending[i].flight_clear = 1'b1;
        pending[i].flight_clear_pos =
            order_index(pending[i].cur_zone, clear_zone, clear_bucket, clear_half);
      end
    end

    if (in_reset) begin
      pending.delete();
      for (int c = 0; c < NUM_CLASSES; c++) begin
        model_bits[c]   = '0;
        cleared_bits[c] = '0;
      end
      return;
    end

    // Issue a new search
    search.valid = search_valid;
    search.class_id = int'(search_class);
    search.cur_zone = search_cur_zone;
    search.start_zone = search_start_zone;
    search.start_bucket = search_start_bucket;
    search.start_half = search_start_half;
    search.tag = search_tag;
    search.issue_bits = zone_order(model_bits[int'(search_class)], search_cur_zone);
    search.cleared_other = zone_order(cleared_bits[int'(search_class)], search_cur_zone);
    search.flight_bits = port_sets(search.class_id, search.cur_zone);
    search.issue_clear = clear_valid && (clear_class == search_class);
    search.issue_clear_pos = order_index(search_cur_zone, clear_zone, clear_bucket, clear_half);
    search.flight_clear = 1'b0;
    search.flight_clear_pos = 0;
    pending.push_back(search);

    // Clear one half and note when the other half of its bucket stays set
    if (clear_valid) begin
      int unsigned index;
      index = abs_index(clear_zone, clear_bucket, clear_half);
      if (model_bits[int'(clear_class)][index]) begin
        half_seen[clear_half?HALF_CLEAR_UPPER : HALF_CLEAR_LOWER]++;
        if (model_bits[int'(clear_class)][index^1]) begin
          half_seen[HALF_CLEAR_KEEPS_OTHER]++;
          cleared_bits[int'(clear_class)][index^1] = 1'b1;
        end
      end
      model_bits[int'(clear_class)][index]   = 1'b0;
      cleared_bits[int'(clear_class)][index] = 1'b0;
    end
    for (int s = 0; s < 2; s++) begin
      if (set_valid[s]) begin
        int unsigned index;
        index = abs_index(set_zone[s], set_bucket[s], set_half[s]);
        half_seen[set_half[s]?HALF_SET_UPPER : HALF_SET_LOWER]++;
        model_bits[int'(set_class[s])][index] = 1'b1;
        cleared_bits[int'(set_class[s])][index^1] = 1'b0;
        if (recent_class.size() < 64) begin
          recent_class.push_back(int'(set_class[s]));
          recent_zone.push_back(set_zone[s]);
          recent_bucket.push_back(set_bucket[s]);
          recent_half.push_back(set_half[s]);
        end
      end
    end
  endtask

  int unsigned cycles;
  int unsigned reset_at;
  int unsigned reset_left;
  bit          was_in_reset;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 50000;
    end
    $display("calendar unit test: %0d classes, %0d buckets per zone, %0d cycles", NUM_CLASSES,
             BUCKETS_PER_ZONE, cycles);

    rst_n = 1'b0;
    passed = 0;
    failed = 0;
    resets_done = 0;
    clears_dropped = 0;
    race_state = 32'h2545_f491;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      model_bits[c]   = '0;
      cleared_bits[c] = '0;
    end
    hot_class = 0;
    hot_bucket = '0;
    hot_zone = 1'b0;
    phase = PHASE_FILL;
    reset_at = cycles / 2 + $urandom_range(0, 100);
    reset_left = 0;
    was_in_reset = 1'b1;

    for (cycle = 0; cycle < cycles + 4; cycle++) begin
      bit in_reset;
      @(negedge clk);

      // Hold reset at the start and once in mid-traffic
      in_reset = (cycle < 4) || (reset_left > 0);
      if (cycle == reset_at) begin
        reset_left = 3;
        in_reset   = 1'b1;
        resets_done++;
        $display("cycle %0d: reset under traffic", cycle);
      end
      if (reset_left > 0) begin
        reset_left--;
      end
      if (cycle >= cycles) begin
        phase = PHASE_SPARSE;
      end

      // Rotate the stimulus phase
      if ((cycle % PHASE_CYCLES) == 0) begin
        phase = phase_e'($urandom_range(0, NUM_PHASES - 1));
        hot_class = $urandom_range(0, NUM_CLASSES - 1);
        hot_zone = 1'($urandom);
        hot_bucket = random_bucket();
      end
      if ((cycle % 5000) == 0) begin
        $display("cycle %0d: %0d passed, %0d failed", cycle, passed, failed);
      end

      drive_cycle();
      if (cycle >= cycles) begin
        search_valid = 1'b0;
      end
      rst_n = !in_reset;
      #1;

      // Outputs of the first reset cycle still come from the state before it
      if (!in_reset || !was_in_reset) begin
        check_outputs();
      end else if (cycle > 0) begin
        check(!result_valid, "result valid in reset");
        check(nonempty == '0, "nonempty in reset");
      end
      advance_model(in_reset);
      was_in_reset = in_reset;
    end

    // Require every start and result kind to have been exercised
    for (int k = 0; k < NUM_START_KINDS; k++) begin
      $display("start %-16s %0d", start_kind_e'(k), start_seen[k]);
      check(start_seen[k] > 0, "start kind never issued");
    end
    for (int k = 0; k < NUM_HIT_KINDS; k++) begin
      $display("result %-22s %0d", hit_kind_e'(k), hit_seen[k]);
      check(hit_seen[k] > 0, "result kind never seen");
    end
    for (int k = 0; k < NUM_ZONE_KINDS; k++) begin
      $display("zones %-18s %0d", zone_kind_e'(k), zone_seen[k]);
      check(zone_seen[k] > 0, "zone occupancy never seen");
    end
    for (int k = 0; k < NUM_RACE_KINDS; k++) begin
      $display("clear %-18s %0d", race_kind_e'(k), race_seen[k]);
      check(race_seen[k] > 0, "clear of the returned bucket never raced");
    end
    for (int k = 0; k < NUM_HALF_KINDS; k++) begin
      $display("halves %-28s %0d", half_kind_e'(k), half_seen[k]);
      check(half_seen[k] > 0, "half case never seen");
    end
    check(resets_done == 1, "reset under traffic");
    $display("clears of unset halves left out: %0d", clears_dropped);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

endmodule

// Loss calibration reference model

package loss_calib_model_pkg;

  localparam longint SLOTS_PER_INTERVAL = 32768;
  localparam longint LOAD_DELAY_SLOTS = 32;
  localparam longint ONE = 65536;
  localparam longint WEIGHT_MAX = 64'h7FFF_FFFF;

  // Loss weight from the target ratio and the two meter sums
  function automatic longint loss_weight(input longint ratio, input longint low,
                                         input longint high);
    longint quotient;
    if (high == 0) begin
      return WEIGHT_MAX;
    end
    quotient = (ratio * low * 256) / high;
    return (quotient > WEIGHT_MAX) ? WEIGHT_MAX : quotient;
  endfunction

  // The same weight in double precision, in units of 1.0
  function automatic real loss_weight_real(input longint ratio, input longint low,
                                           input longint high);
    return (real'(ratio) / 256.0) * real'(low) / real'(high);
  endfunction

  function automatic longint clamp(input longint value, input longint limit);
    if (value > limit) begin
      return limit;
    end
    if (value < -limit) begin
      return -limit;
    end
    return value;
  endfunction

  class loss_calib_model;
    int     num_classes;
    longint slot;
    longint count          [];
    longint meter          [];
    longint deficit        [];
    longint cnt;
    longint lw;
    longint pending_lw;
    longint pending_ratio;
    longint pending_low;
    longint pending_high;
    int     fallbacks;
    int     counter_clamps;
    int     deficit_clamps;

    function new(int classes);
      num_classes = classes;
      count = new[classes];
      meter = new[classes];
      deficit = new[classes];
      reset();
    endfunction

    function void reset();
      fallbacks = 0;
      counter_clamps = 0;
      deficit_clamps = 0;
      slot = 0;
      cnt = 0;
      lw = ONE;
      pending_lw = ONE;
      foreach (meter[c]) begin
        count[c]   = 0;
        meter[c]   = 0;
        deficit[c] = 0;
      end
    endfunction

    function longint priority_sum(input bit high);
      longint sum = 0;
      for (int c = 0; c < num_classes; c++) begin
        if ((c % 2 == 1) == high) begin
          sum += meter[c];
        end
      end
      return sum;
    endfunction

    // Apply the updates made at the start of the slot, before its steps.
    // Returns 1 when a new loss weight was loaded.
    function bit start_slot(input longint ratio);
      bit loaded = 0;
      if (slot > 0 && slot % SLOTS_PER_INTERVAL == 0) begin
        foreach (meter[c]) begin
          meter[c] = meter[c] - (meter[c] >> 2) + count[c] * 64;
          count[c] = 0;
        end
        pending_ratio = ratio;
        pending_low   = priority_sum(0);
        pending_high  = priority_sum(1);
        pending_lw    = loss_weight(ratio, pending_low, pending_high);
      end
      if (slot >= SLOTS_PER_INTERVAL && slot % SLOTS_PER_INTERVAL == LOAD_DELAY_SLOTS) begin
        lw = pending_lw;
        cnt = clamp(cnt, lw);
        loaded = 1;
      end
      return loaded;
    endfunction

    function bit want_low();
      return cnt + ONE <= lw;
    endfunction

    // Priority of a discard: 1 for high
    function bit discard_priority(input bit threshold, input bit eligible[]);
      bit wanted_high;
      bit any_wanted = 0;
      wanted_high = !threshold && !want_low();
      for (int c = 0; c < num_classes; c++) begin
        if (eligible[c] && ((c % 2 == 1) == wanted_high)) begin
          any_wanted = 1;
        end
      end
      return any_wanted ? wanted_high : !wanted_high;
    endfunction

    // Run one discard and return the victim class
    function int discard(input bit threshold, input bit eligible[], output bit high);
      bit     wanted_high;
      bit     fallback;
      longint sum;
      int     victim = -1;
      wanted_high = !threshold && !want_low();
      high = discard_priority(threshold, eligible);
      fallback = (high != wanted_high);

      if (high) begin
        cnt -= lw;
      end else begin
        cnt += ONE;
      end
      if (fallback) begin
        fallbacks++;
        if (clamp(cnt, lw) != cnt) begin
          counter_clamps++;
        end
        cnt = clamp(cnt, lw);
      end

      sum = priority_sum(high);
      for (int c = 0; c < num_classes; c++) begin
        if ((c % 2 == 1) == high) begin
          deficit[c] += meter[c];
          if (eligible[c] && (victim < 0 || deficit[c] > deficit[victim])) begin
            victim = c;
          end
        end
      end
      deficit[victim] -= sum;
      for (int c = 0; c < num_classes; c++) begin
        if ((c % 2 == 1) == high) begin
          if (clamp(deficit[c], sum) != deficit[c]) begin
            deficit_clamps++;
          end
          deficit[c] = clamp(deficit[c], sum);
        end
      end
      return victim;
    endfunction

    function void admit(input int class_id);
      count[class_id]++;
    endfunction

    function void end_slot();
      slot++;
    endfunction
  endclass

endpackage

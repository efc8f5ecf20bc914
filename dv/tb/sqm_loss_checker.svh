// Loss accuracy checker

class sqm_loss_checker;
  localparam int OVERHEAD_BYTES = 20;

  int unsigned num_classes;
  sqm_model model;

  // Flows under measurement, set up by the test
  int flow_slot[16384];
  int unsigned flow_id[$];
  int unsigned flow_class[$];

  // Window control
  bit measuring = 0;
  int unsigned high_goal = 4000;
  longint cycle = 0;
  longint start_cycle = 0;
  longint stop_cycle = 0;

  // Counts of the window
  longint offered[8];
  longint discarded[8];
  longint flow_offered[$];
  longint flow_discarded[$];
  longint flow_sent[$];
  longint offered_bytes = 0;
  longint sent_bytes = 0;
  longint high_discards = 0;

  // Removal figures of each flow, from the port transfers and the model
  longint enqueue_cycle[int unsigned];
  longint flow_sent_age[$];
  longint flow_discarded_age[$];
  longint flow_held_sum[$];
  longint held_samples = 0;
  longint next_checkpoint = 500;
  longint share_min_discards = 200;

  function new(int unsigned classes);
    num_classes = classes;
    foreach (flow_slot[f]) flow_slot[f] = -1;
  endfunction

  function void add_flow(int unsigned flow, int unsigned class_id);
    flow_slot[flow] = flow_id.size();
    flow_id.push_back(flow);
    flow_class.push_back(class_id);
    flow_offered.push_back(0);
    flow_discarded.push_back(0);
    flow_sent.push_back(0);
    flow_sent_age.push_back(0);
    flow_discarded_age.push_back(0);
    flow_held_sum.push_back(0);
  endfunction

  // Open the window with every count at zero
  function void start(int unsigned goal, sqm_model scoring_model);
    foreach (offered[c]) begin
      offered[c]   = 0;
      discarded[c] = 0;
    end
    foreach (flow_offered[i]) begin
      flow_offered[i] = 0;
      flow_discarded[i] = 0;
      flow_sent[i] = 0;
      flow_sent_age[i] = 0;
      flow_discarded_age[i] = 0;
      flow_held_sum[i] = 0;
    end
    offered_bytes = 0;
    sent_bytes = 0;
    high_discards = 0;
    held_samples = 0;
    next_checkpoint = 500;
    high_goal = goal;
    model = scoring_model;
    start_cycle = cycle;
    measuring = 1;
  endfunction

  // Age of a removed packet in cycles from its enqueue transfer, or -1 when
  // its flow is not measured
  function longint removal_age(int unsigned handle);
    longint age;
    if (!enqueue_cycle.exists(handle)) return -1;
    age = cycle - enqueue_cycle[handle];
    enqueue_cycle.delete(handle);
    return age;
  endfunction

  // Count the transfers of one cycle; the window closes at the high discard
  // that reaches the goal
  function void sample (bit arrival, int unsigned arrival_flow, int unsigned arrival_length,
                        int unsigned arrival_handle, bit sent, int unsigned sent_length,
                        int unsigned sent_flow, int unsigned sent_handle, bit discard, bit pushout,
                        int unsigned discard_flow, int unsigned discard_handle);
    int index;
    longint age;
    cycle++;

    // Track the enqueue cycle of every packet of a measured flow
    if (arrival && flow_slot[arrival_flow] >= 0) enqueue_cycle[arrival_handle] = cycle;
    age = sent ? removal_age(sent_handle) : -1;
    if (measuring && age >= 0) flow_sent_age[flow_slot[sent_flow]] += age;
    age = discard ? removal_age(discard_handle) : -1;
    if (measuring && pushout && age >= 0) flow_discarded_age[flow_slot[discard_flow]] += age;
    if (!measuring) return;

    // Sample the packets that each flow holds
    foreach (flow_id[i]) flow_held_sum[i] += model.flow_count[flow_id[i]];
    held_samples++;

    if (arrival) begin
      index = flow_slot[arrival_flow];
      if (index >= 0) begin
        offered[flow_class[index]]++;
        flow_offered[index]++;
      end
      offered_bytes += longint'(arrival_length) + OVERHEAD_BYTES;
    end
    if (sent) begin
      sent_bytes += longint'(sent_length) + OVERHEAD_BYTES;
      index = flow_slot[sent_flow];
      if (index >= 0) flow_sent[index]++;
    end
    if (discard && pushout) begin
      index = flow_slot[discard_flow];
      if (index < 0) return;
      discarded[flow_class[index]]++;
      flow_discarded[index]++;
      if (flow_class[index] % 2 == 1) high_discards++;
      if (high_discards == next_checkpoint) begin
        report_checkpoint();
        next_checkpoint *= 2;
      end
      if (high_discards >= high_goal) begin
        measuring  = 0;
        stop_cycle = cycle;
      end
    end
  endfunction

  function longint priority_count(bit high, bit of_discards);
    longint total;
    total = 0;
    for (int c = int'(high); c < int'(num_classes); c += 2)
    total += of_discards ? discarded[c] : offered[c];
    return total;
  endfunction

  function real rate(longint part, longint whole);
    return (whole == 0) ? 0.0 : real'(part) / real'(whole);
  endfunction

  function real class_loss(int unsigned class_id);
    return rate(discarded[class_id], offered[class_id]);
  endfunction

  // Low loss rate over high loss rate
  function real loss_ratio();
    real high_loss;
    high_loss = rate(priority_count(1, 1), priority_count(1, 0));
    if (high_loss == 0.0) return 0.0;
    return rate(priority_count(0, 1), priority_count(0, 0)) / high_loss;
  endfunction

  // Largest over smallest loss rate among the classes of one loss priority, less one
  function real class_spread(bit high);
    real lowest;
    real highest;
    lowest  = 2.0;
    highest = 0.0;
    for (int c = int'(high); c < int'(num_classes); c += 2) begin
      if (offered[c] == 0) continue;
      if (class_loss(c) < lowest) lowest = class_loss(c);
      if (class_loss(c) > highest) highest = class_loss(c);
    end
    if (highest == 0.0) return 0.0;
    if (lowest == 0.0) return 1.0e9;
    return highest / lowest - 1.0;
  endfunction

  // Discard share of a flow within its class over its offered share, less one
  function real share_error(int unsigned index);
    int unsigned class_id;
    real offered_share;
    class_id = flow_class[index];
    offered_share = rate(flow_offered[index], offered[class_id]);
    if (offered_share == 0.0) return 1.0e9;
    return rate(flow_discarded[index], discarded[class_id]) / offered_share - 1.0;
  endfunction

  // Largest share error over the flows with enough discards
  function real worst_share_error(longint min_discards, output int worst,
                                  output int unsigned checked);
    real worst_error;
    real error;
    worst_error = 0.0;
    worst = -1;
    checked = 0;
    foreach (flow_id[i]) begin
      if (flow_discarded[i] < min_discards) continue;
      checked++;
      error = share_error(i);
      if (error < 0.0) error = -error;
      if (worst < 0 || error > worst_error) begin
        worst_error = error;
        worst = i;
      end
    end
    return worst_error;
  endfunction

  // Pushouts over all removals of a flow
  function real pushout_fraction(int unsigned index);
    return rate(flow_discarded[index], flow_discarded[index] + flow_sent[index]);
  endfunction

  // Share error that chance alone gives a flow whose removals are pushed out
  // independently at its own pushout fraction
  function real chance_error(int unsigned index);
    if (flow_discarded[index] == 0) return 1.0;
    return $sqrt((1.0 - pushout_fraction(index)) / real'(flow_discarded[index]));
  endfunction

  // Pushout fraction, mean removal ages, mean packets held and chance error
  function string flow_figures(int unsigned index);
    real fraction;
    real sent_age;
    real pushout_age;
    real held;
    real chance;
    fraction = pushout_fraction(index);
    sent_age = rate(flow_sent_age[index], flow_sent[index]);
    pushout_age = rate(flow_discarded_age[index], flow_discarded[index]);
    held = rate(flow_held_sum[index], held_samples);
    chance = chance_error(index);
    return $sformatf(
        "pushout fraction %0.4f, mean age transmit %0.1f pushout %0.1f, mean held %0.2f, chance %0.4f",
        fraction,
        sent_age,
        pushout_age,
        held,
        chance
    );
  endfunction

  // Print the share errors at a checkpoint of the window
  function void report_checkpoint();
    int worst;
    int unsigned checked;
    real worst_error;
    real chance;
    string errors;
    worst_error = worst_share_error(share_min_discards, worst, checked);
    chance = (worst < 0) ? 0.0 : chance_error(worst);
    errors = "";
    foreach (flow_id[i]) begin
      errors = {errors, $sformatf(" %0d:%0.3f/%0d", flow_id[i], share_error(i), flow_discarded[i])};
    end
    tb_note($sformatf(
            "checkpoint %0d high discards at cycle %0d: worst share error %0.4f of %0d flows, chance %0.4f",
            high_discards,
            cycle,
            worst_error,
            checked,
            chance
            ));
    tb_note($sformatf("checkpoint %0d flow:error/discards%s", high_discards, errors));
  endfunction

  // Offered wire bytes over transmitted wire bytes
  function real overload();
    return rate(offered_bytes, sent_bytes);
  endfunction
endclass

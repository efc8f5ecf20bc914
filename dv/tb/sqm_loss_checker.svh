// Loss accuracy checker

class sqm_loss_checker;
  localparam int OVERHEAD_BYTES = 20;

  int unsigned num_classes;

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
  endfunction

  // Open the window with every count at zero
  function void start(int unsigned goal);
    foreach (offered[c]) begin
      offered[c]   = 0;
      discarded[c] = 0;
    end
    foreach (flow_offered[i]) begin
      flow_offered[i] = 0;
      flow_discarded[i] = 0;
      flow_sent[i] = 0;
    end
    offered_bytes = 0;
    sent_bytes = 0;
    high_discards = 0;
    high_goal = goal;
    start_cycle = cycle;
    measuring = 1;
  endfunction

  // Count the transfers of one cycle; the window closes at the high discard
  // that reaches the goal
  function void sample (bit arrival, int unsigned arrival_flow, int unsigned arrival_length,
                        bit sent, int unsigned sent_length, int unsigned sent_flow, bit pushout,
                        int unsigned discard_flow);
    int index;
    cycle++;
    if (!measuring) return;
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
    if (pushout) begin
      index = flow_slot[discard_flow];
      if (index < 0) return;
      discarded[flow_class[index]]++;
      flow_discarded[index]++;
      if (flow_class[index] % 2 == 1) high_discards++;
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

  // Offered wire bytes over transmitted wire bytes
  function real overload();
    return rate(offered_bytes, sent_bytes);
  endfunction
endclass

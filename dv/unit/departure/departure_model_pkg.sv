// Departure unit reference model

package departure_model_pkg;

  localparam int unsigned FINISH_BITS = 48;
  localparam longint unsigned FINISH_MASK = (64'd1 << FINISH_BITS) - 1;
  localparam int KEY_LIMIT = 1 << 30;
  localparam int unsigned INSERTION_WIDTH = 40;

  typedef struct {
    int unsigned     handle;
    int unsigned     length;
    int unsigned     due;
    longint unsigned product;
  } packet_t;

  typedef struct {
    bit                valid;
    int unsigned flow;
    int unsigned       class_id;
    packet_t           packet;
    bit                restamped;
  } removal_t;

  class departure_model;

    int unsigned     num_classes;
    int unsigned     num_flows;
    int unsigned     bucket_bits;
    int unsigned     window_depth;

    // Flow state
    packet_t         packets                [] [$];
    longint unsigned finish                 [];
    longint unsigned insertion              [];
    longint          visible_slot           [];
    longint unsigned prev_finish            [];
    int unsigned     prev_epoch             [];
    bit              prev_valid             [];
    int unsigned     flow_class             [];

    // Class state
    longint unsigned virtual_time           [];
    bit              zone                   [];
    int unsigned     epoch                  [];
    int unsigned     shift                  [];
    int unsigned     class_packets          [];
    longint          removal_slot           [];
    longint          held_slot              [];
    int unsigned     backlog                [] [$];

    longint unsigned next_insertion;
    longint          slot;
    bit              half_decides;

    // Reach counters of the frontier, zone and order cases
    int unsigned     full_window_inserts;
    int unsigned     held_tail_inserts;
    int unsigned     frontier_inserts;
    int unsigned     empty_class_inserts;
    int unsigned     other_zone_inserts;
    int unsigned     zone_flips;
    int unsigned     restarts;
    int unsigned     restamps;
    int unsigned     previous_finish_stamps;
    int unsigned     half_choices;
    int unsigned     restamp_insert_slots;
    int unsigned     raises;
    int unsigned     raises_by_next_removal;
    int unsigned     raises_by_departure;
    int unsigned     raises_behind_flow;
    int unsigned     raises_ahead_of_flow;
    int unsigned     holds;

    function new(int unsigned classes, int unsigned flows, int unsigned buckets_per_zone,
                 int unsigned depth);
      num_classes   = classes;
      num_flows     = flows;
      bucket_bits   = $clog2(buckets_per_zone);
      window_depth  = depth;
      packets       = new[flows];
      finish        = new[flows];
      insertion     = new[flows];
      visible_slot  = new[flows];
      prev_finish   = new[flows];
      prev_epoch    = new[flows];
      prev_valid    = new[flows];
      flow_class    = new[flows];
      virtual_time  = new[classes];
      zone          = new[classes];
      epoch         = new[classes];
      shift         = new[classes];
      class_packets = new[classes];
      removal_slot  = new[classes];
      held_slot     = new[classes];
      backlog       = new[classes];
      reset();
    endfunction

    // Return every flow and class to its reset state
    function void reset();
      for (int unsigned f = 0; f < num_flows; f++) begin
        packets[f].delete();
        finish[f]       = 0;
        insertion[f]    = 0;
        visible_slot[f] = 0;
        prev_finish[f]  = 0;
        prev_epoch[f]   = 0;
        prev_valid[f]   = 0;
        flow_class[f]   = 0;
      end
      for (int unsigned c = 0; c < num_classes; c++) begin
        virtual_time[c]  = 0;
        zone[c]          = 0;
        epoch[c]         = 0;
        class_packets[c] = 0;
        removal_slot[c]  = -1;
        held_slot[c]     = -1;
        backlog[c].delete();
      end
      next_insertion = 0;
      slot           = 0;
      clear_reach();
    endfunction

    function void clear_reach();
      full_window_inserts    = 0;
      held_tail_inserts      = 0;
      frontier_inserts       = 0;
      empty_class_inserts    = 0;
      other_zone_inserts     = 0;
      zone_flips             = 0;
      restarts               = 0;
      restamps               = 0;
      previous_finish_stamps = 0;
      half_choices           = 0;
      restamp_insert_slots   = 0;
      raises                 = 0;
      raises_by_next_removal = 0;
      raises_by_departure    = 0;
      raises_behind_flow     = 0;
      raises_ahead_of_flow   = 0;
      holds                  = 0;
    endfunction

    // Calendar position of a finish time
    function int unsigned bucket_of(longint unsigned value, int unsigned class_id);
      return int'((value >> shift[class_id]) & ((64'd1 << bucket_bits) - 1));
    endfunction

    function bit zone_of(longint unsigned value, int unsigned class_id);
      return bit'((value >> (shift[class_id] + bucket_bits)) & 1);
    endfunction

    function bit half_of(longint unsigned value, int unsigned class_id);
      if (shift[class_id] == 0) return 1'b0;
      return bit'((value >> (shift[class_id] - 1)) & 1);
    endfunction

    // Order of a flow in its class, lowest first: zone, bucket, half, insertion
    function longint unsigned rank_of(int unsigned flow, bit with_half);
      int unsigned     class_id = flow_class[flow];
      longint unsigned position;
      position = {bit'(zone_of(finish[flow], class_id) != zone[class_id])} << 14;
      position = position | (longint'(bucket_of(finish[flow], class_id)) << 1);
      if (with_half) position = position | half_of(finish[flow], class_id);
      return (position << INSERTION_WIDTH) | insertion[flow];
    endfunction

    // Count the flows of a class ordered ahead of a flow
    function int unsigned flows_ahead(int unsigned flow);
      int unsigned count = 0;
      foreach (backlog[flow_class[flow]][i]) begin
        int unsigned other = backlog[flow_class[flow]][i];
        if (other != flow && rank_of(other, 1'b1) < rank_of(flow, 1'b1)) count++;
      end
      return count;
    endfunction

    // Head flow of a class in the current slot, -1 when the class has no visible flow
    function int head_flow(int unsigned class_id);
      int              best = -1;
      int              best_no_half = -1;
      longint unsigned best_rank;
      longint unsigned best_rank_no_half;
      if (held_slot[class_id] == slot) return -1;
      foreach (backlog[class_id][i]) begin
        int unsigned flow = backlog[class_id][i];
        if (visible_slot[flow] > slot) continue;
        if (best < 0 || rank_of(flow, 1'b1) < best_rank) begin
          best      = int'(flow);
          best_rank = rank_of(flow, 1'b1);
        end
        if (best_no_half < 0 || rank_of(flow, 1'b0) < best_rank_no_half) begin
          best_no_half      = int'(flow);
          best_rank_no_half = rank_of(flow, 1'b0);
        end
      end
      half_decides = (best != best_no_half);
      return best;
    endfunction

    function bit has_head(int unsigned class_id);
      return head_flow(class_id) >= 0;
    endfunction

    // Clamped EDD key of a due time
    function int edd_key(int unsigned due, int unsigned now);
      int distance = int'(due - now);
      if (distance < -KEY_LIMIT) return -KEY_LIMIT;
      if (distance > KEY_LIMIT - 1) return KEY_LIMIT - 1;
      return distance;
    endfunction

    // Class with the smallest key, ties to the lowest class, -1 when no class has a head
    function int edd_choice(int unsigned now);
      int best = -1;
      int best_key;
      for (int unsigned c = 0; c < num_classes; c++) begin
        int flow = head_flow(c);
        int key;
        if (flow < 0) continue;
        key = edd_key(packets[flow][0].due, now);
        if (best < 0 || key < best_key) begin
          best     = int'(c);
          best_key = key;
        end
      end
      return best;
    endfunction

    // Keep a class without a head in the next slot after a pushout that passed a new flow
    function void hold_next(int unsigned class_id);
      held_slot[class_id] = slot + 1;
      holds++;
    endfunction

    // Remove the head packet of a class, by departure or pushout
    function removal_t remove(int unsigned class_id);
      removal_t        removal;
      int              flow = head_flow(class_id);
      longint unsigned removed_finish;
      removal.valid = 1'b0;
      if (flow < 0) return removal;
      if (half_decides) half_choices++;
      removal.valid    = 1'b1;
      removal.flow     = flow;
      removal.class_id = class_id;
      removal.packet   = packets[flow].pop_front();
      removed_finish   = finish[flow];
      class_packets[class_id]--;
      removal_slot[class_id] = slot;

      if (zone_of(removed_finish, class_id) != zone[class_id]) begin
        zone[class_id] = zone_of(removed_finish, class_id);
        zone_flips++;
      end
      virtual_time[class_id] = removed_finish;

      if (packets[flow].size() != 0) begin
        finish[flow]      = (removed_finish + packets[flow][0].product) & FINISH_MASK;
        insertion[flow]   = next_insertion++;
        removal.restamped = 1'b1;
        restamps++;
      end else begin
        prev_finish[flow] = removed_finish;
        prev_epoch[flow]  = epoch[class_id];
        prev_valid[flow]  = 1'b1;
        foreach (backlog[class_id][i]) begin
          if (backlog[class_id][i] == flow) begin
            backlog[class_id].delete(i);
            break;
          end
        end
        removal.restamped = 1'b0;
      end

      if (class_packets[class_id] == 0) begin
        virtual_time[class_id] = 0;
        zone[class_id]         = 0;
        epoch[class_id]        = (epoch[class_id] + 1) % 65536;
        restarts++;
      end
      return removal;
    endfunction

    // Admit a packet, stamping its flow when it becomes backlogged
    // Returns 1 when the flow became backlogged.
    function bit admit(int unsigned flow, int unsigned class_id, packet_t packet);
      bit new_head = (packets[flow].size() == 0);
      flow_class[flow] = class_id;
      if (new_head) begin
        longint unsigned distance;
        longint unsigned base;
        bit              zone_held = 1'b0;
        int unsigned     tail_ahead = 0;
        bit              bucket_held = 1'b0;
        int              tail = -1;

        distance = (prev_finish[flow] - virtual_time[class_id]) & FINISH_MASK;
        base     = virtual_time[class_id];
        if (prev_valid[flow] && prev_epoch[flow] == epoch[class_id] &&
            distance < (64'd1 << shift[class_id]) &&
            (prev_finish[flow] >> shift[class_id]) == (virtual_time[class_id] >> shift[class_id])) begin
          base = prev_finish[flow];
          if (base != virtual_time[class_id]) previous_finish_stamps++;
        end
        finish[flow]       = (base + packet.product) & FINISH_MASK;
        insertion[flow]    = next_insertion++;
        visible_slot[flow] = slot + 2;

        // Record which frontier case the insert meets
        if (class_packets[class_id] == 0) empty_class_inserts++;
        foreach (backlog[class_id][i]) begin
          int unsigned other = backlog[class_id][i];
          if (zone_of(finish[other], class_id) == zone[class_id]) zone_held = 1'b1;
          if (zone_of(
                  finish[other], class_id
              ) == zone_of(
                  finish[flow], class_id
              ) && bucket_of(
                  finish[other], class_id
              ) == bucket_of(
                  finish[flow], class_id
              ) && half_of(
                  finish[other], class_id
              ) == half_of(
                  finish[flow], class_id
              ) && (tail < 0 || insertion[other] > insertion[tail])) begin
            tail = int'(other);
          end
        end
        if (tail >= 0 && flows_ahead(tail) < window_depth) bucket_held = 1'b1;
        if (zone_held && zone_of(finish[flow], class_id) != zone[class_id]) other_zone_inserts++;
        if (bucket_held) held_tail_inserts++;
        backlog[class_id].push_back(flow);
        tail_ahead = flows_ahead(flow);
        if (tail_ahead < window_depth && backlog[class_id].size() > window_depth) begin
          full_window_inserts++;
        end
        if (tail_ahead >= window_depth && tail_ahead <= window_depth + 1) frontier_inserts++;
      end
      packets[flow].push_back(packet);
      class_packets[class_id]++;
      return new_head;
    endfunction

    // Raise the stamp of every flow that is visible from the next slot and that the virtual time
    // of its class has passed, keeping its insertion order. The class of this slot's departure,
    // or -1, only counts the raises.
    function void check_stamps(int departed_class);
      for (int unsigned c = 0; c < num_classes; c++) begin
        foreach (backlog[c][i]) begin
          int unsigned flow = backlog[c][i];
          if (visible_slot[flow] == slot + 1 &&
              ((finish[flow] - virtual_time[c]) & FINISH_MASK) >= (64'd1 << (FINISH_BITS - 1))) begin
            finish[flow] = virtual_time[c];
            raises++;
            if (removal_slot[c] == slot) raises_by_next_removal++;
            if (departed_class == int'(c)) raises_by_departure++;

            // Record the flows of its new list that it follows or goes before
            foreach (backlog[c][j]) begin
              int unsigned other = backlog[c][j];
              if (other != flow && (rank_of(
                      other, 1'b1
                  ) >> INSERTION_WIDTH) == (rank_of(
                      flow, 1'b1
                  ) >> INSERTION_WIDTH)) begin
                if (insertion[other] < insertion[flow]) raises_behind_flow++;
                else raises_ahead_of_flow++;
              end
            end
          end
        end
      end
    endfunction

    function int unsigned total_packets();
      int unsigned total = 0;
      for (int unsigned c = 0; c < num_classes; c++) total += class_packets[c];
      return total;
    endfunction

  endclass

endpackage

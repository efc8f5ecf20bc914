// Testbench run state, verdict and handle pool

// Testbench processes update their own state with blocking assignments and
// hand port values to int-based tasks, so these warnings are waived here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// State starts at a known value, BFM outputs are driven by the clocked process
// and by the directed tasks, and task results are used only in part.
/* verilator lint_off PROCASSINIT */
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */

package sqm_tb_pkg;

  string test_name = "none";
  int unsigned seed = 1;
  bit finished = 0;
  string miss_kinds[$];
  int unsigned miss_counts[$];

  // Join a failure and every kind of miss of the run into one verdict
  function automatic string verdict_text(string failure);
    string text;
    text = failure;
    foreach (miss_kinds[i]) begin
      if (text != "") text = {text, "; "};
      text = {text, "miss: ", miss_kinds[i]};
      if (miss_counts[i] > 1) text = {text, $sformatf(" (%0d times)", miss_counts[i])};
    end
    return text;
  endfunction

  // Print the single verdict line of the run and stop
  function automatic void tb_fail(string message);
    if (finished) return;
    finished = 1;
    $display("FAIL %s seed=%0d %s", test_name, seed, verdict_text(message));
    $fatal(1, "test failed");
  endfunction

  // Report a target that was missed and go on, so that every later check
  // still runs. The run fails at its end, and misses of one kind are counted
  // in one entry of the verdict.
  function automatic void tb_miss(string kind, string detail = "");
    int found[$];
    if (finished) return;
    $display("MISS %s seed=%0d %s%s", test_name, seed, kind, (detail == "") ? "" : {": ", detail});
    found = miss_kinds.find_first_index(item) with (item == kind);
    if (found.size() != 0) begin
      miss_counts[found[0]]++;
    end else begin
      miss_kinds.push_back(kind);
      miss_counts.push_back(1);
    end
  endfunction

  function automatic void tb_note(string message);
    $display("[%0t] %s", $time, message);
  endfunction

  // Buffer handles of the packet buffer manager
  class handle_pool;
    bit outstanding[1 << 20];
    int unsigned in_flight;
    int unsigned next_handle;
    int unsigned issued;
    int unsigned returned;

    function new();
      forget();
      next_handle = 0;
    endfunction

    // Give out a handle that is not in flight
    function int unsigned issue();
      while (outstanding[next_handle]) next_handle = (next_handle + 1) & 20'hFFFFF;
      outstanding[next_handle] = 1;
      in_flight++;
      issued++;
      issue = next_handle;
      next_handle = (next_handle + 1 + ($urandom % 4)) & 20'hFFFFF;
    endfunction

    // Find a handle that is not in flight without taking it
    function int unsigned next_free();
      while (outstanding[next_handle]) next_handle = (next_handle + 1) & 20'hFFFFF;
      return next_handle;
    endfunction

    // Mark a handle chosen by a directed test as in flight
    function bit claim(int unsigned handle);
      if (outstanding[handle]) return 0;
      outstanding[handle] = 1;
      in_flight++;
      issued++;
      return 1;
    endfunction

    // Take a handle back from the transmit or discard stream
    function bit give_back(int unsigned handle);
      if (!outstanding[handle]) return 0;
      outstanding[handle] = 0;
      in_flight--;
      returned++;
      return 1;
    endfunction

    // Reset with the block: handles in flight are forgotten
    function void forget();
      for (int i = 0; i < (1 << 20); i++) outstanding[i] = 0;
      in_flight = 0;
    endfunction
  endclass

  handle_pool pool = new();

endpackage

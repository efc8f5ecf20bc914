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

  // Print the single failure line of the run and stop
  function automatic void tb_fail(string message);
    if (finished) return;
    finished = 1;
    $display("FAIL %s seed=%0d %s", test_name, seed, message);
    $fatal(1, "test failed");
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

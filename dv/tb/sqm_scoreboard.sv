// Scoreboard: port monitor, reference model and checks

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

module sqm_scoreboard
  import sqm_tb_pkg::*;
  import sqm_model_pkg::*;
#(
    parameter int unsigned NUM_FLOWS = 16384,
    parameter int unsigned NUM_CELLS = 16384,
    parameter int unsigned NUM_DELAY_CLASSES = 4,
    parameter int unsigned BUCKETS_PER_ZONE = 4096
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_enq_valid,
    input logic        i_enq_ready,
    input logic [13:0] i_enq_flow,
    input logic [13:0] i_enq_length,
    input logic [19:0] i_enq_handle,
    input logic        i_tx_valid,
    input logic        i_tx_ready,
    input logic [19:0] i_tx_handle,
    input logic [13:0] i_tx_length,
    input logic [13:0] i_tx_flow,
    input logic [ 2:0] i_tx_class,
    input logic        i_disc_valid,
    input logic        i_disc_ready,
    input logic [19:0] i_disc_handle,
    input logic [13:0] i_disc_length,
    input logic [13:0] i_disc_flow,
    input logic [ 2:0] i_disc_class,
    input logic [ 2:0] i_disc_reason,
    input logic        i_psel,
    input logic        i_penable,
    input logic        i_pwrite,
    input logic [17:0] i_paddr,
    input logic [31:0] i_pwdata,
    input logic [ 3:0] i_pstrb,
    input logic [31:0] i_prdata,
    input logic        i_pready,
    input logic        i_pslverr
);

  sqm_model model;

  // Cycle numbering since the end of the last reset
  longint cycle = 0;
  bit in_reset = 0;
  bit enq_last = 0;
  longint last_progress = 0;
  longint last_enqueue = 0;

  // Run statistics
  int unsigned enq_count = 0;
  int unsigned tx_count = 0;
  int unsigned disc_count = 0;
  int unsigned reason_count[8];
  int unsigned read_count = 0;
  int unsigned write_count = 0;
  int unsigned resets = 0;

  // Transmitted handles, kept while a directed test asks for them
  bit keep_log = 0;
  int unsigned tx_log[$];

  // Valid handles of each flow in transfer order
  int unsigned flow_fifo[16384][$];
  bit barred[2][1 << 20];

  bit trace = 0;

  // APB access phase under way and the flow-table accesses timed
  longint apb_start = -1;
  int unsigned table_accesses = 0;

  initial begin
    model = new(NUM_FLOWS, NUM_CELLS, NUM_DELAY_CLASSES, BUCKETS_PER_ZONE);
    trace = $test$plusargs("trace");
  end

  function automatic string port_text(logic [19:0] handle, logic [13:0] length, logic [13:0] flow,
                                      logic [2:0] class_id, logic [2:0] reason);
    return $sformatf(
        "handle=0x%05h length=%0d flow=%0d class=%0d reason=%0d",
        handle,
        length,
        flow,
        class_id,
        reason
    );
  endfunction

  function automatic string model_text(out_entry_t entry);
    return port_text(entry.handle, entry.length, entry.flow, entry.class_id, entry.reason);
  endfunction

  function automatic void mismatch(string what, string expected, string seen);
    tb_fail($sformatf("cycle=%0d %s mismatch: expected %s seen %s", cycle, what, expected, seen));
  endfunction

  // Per-flow order and handle conservation of a packet that leaves. The two
  // output streams stall independently, so a packet may leave on one stream
  // before an older packet of its flow that waits on the other stream. Every
  // older packet still buffered is then barred from the stream just used.
  function automatic void check_leave(logic [19:0] handle, logic [13:0] flow, bit from_queue,
                                      bit on_discard);
    int position;
    if (!pool.give_back(handle))
      mismatch("handle conservation", "a handle in flight", $sformatf(
               "handle 0x%05h that is not in flight", handle));
    if (!from_queue) return;
    position = -1;
    foreach (flow_fifo[flow][i]) begin
      if (flow_fifo[flow][i] == handle) begin
        position = i;
        break;
      end
    end
    if (position < 0 || barred[on_discard][handle])
      mismatch($sformatf("flow %0d order", flow),
               (flow_fifo[flow].size() == 0) ? "nothing" : $sformatf(
               "handle 0x%05h", flow_fifo[flow][0]), $sformatf("handle 0x%05h", handle));
    for (int i = 0; i < position; i++) barred[on_discard][flow_fifo[flow][i]] = 1;
    barred[0][handle] = 0;
    barred[1][handle] = 0;
    flow_fifo[flow].delete(position);
  endfunction

  // Output timing: an entry is never seen before S(k) + 4, and valid rises
  // without waiting for ready. The specification leaves the latency free, so
  // the second check only catches an entry withheld for OUTPUT_PATIENCE cycles.
  localparam longint OUTPUT_PATIENCE = 1000;

  function automatic void check_output_timing(string stream, bit valid, out_entry_t entry,
                                              bit present);
    longint decided;
    if (!present) begin
      if (valid) tb_fail($sformatf("cycle=%0d %s valid high with nothing decided", cycle, stream));
      return;
    end
    decided = longint'(model.init_cycles) + 2 * longint'(entry.slot);
    if (valid && cycle < decided + 4)
      tb_fail($sformatf(
              "cycle=%0d %s entry of slot %0d seen before S(k) + 4 = %0d",
              cycle,
              stream,
              entry.slot,
              decided + 4
              ));
    if (!valid && cycle > decided + OUTPUT_PATIENCE)
      tb_fail($sformatf(
              "cycle=%0d %s entry of slot %0d (%s) not offered after %0d cycles",
              cycle,
              stream,
              entry.slot,
              model_text(
                  entry
              ),
              cycle - decided
              ));
  endfunction

  // An accepted flow-table write reclassifies the descriptors of its flow
  // transferred from two cycles before it, which are the last ones of the flow
  function automatic void refresh_flow_order(int unsigned flow, longint write_cycle);
    foreach (model.input_queue[i]) begin
      if (model.input_queue[i].flow == 14'(flow) &&
          longint'(model.input_queue[i].cycle) + 2 >= write_cycle) begin
        foreach (flow_fifo[flow][j]) begin
          if (flow_fifo[flow][j] == model.input_queue[i].handle) begin
            flow_fifo[flow].delete(j);
            break;
          end
        end
      end
    end
    foreach (model.input_queue[i])
    if (model.input_queue[i].flow == 14'(flow) &&
        longint'(model.input_queue[i].cycle) + 2 >= write_cycle &&
        model.input_queue[i].reason == 3'(REASON_NONE))
      flow_fifo[flow].push_back(model.input_queue[i].handle);
  endfunction

  // Completion cycle of an APB access against section Handshakes
  function automatic void check_apb_timing(logic [17:0] address, bit write, longint start);
    int unsigned index;
    int unsigned kind;
    longint init;
    bit late;
    kind = model.decode(address, index);
    init = longint'(model.init_cycles);
    if (kind == REG_UNMAPPED) return;
    if (kind != REG_FLOW) begin
      if (cycle != start)
        tb_fail($sformatf(
                "cycle=%0d register %s of 0x%05h began its access phase in cycle %0d, %s",
                cycle,
                write ? "write" : "read",
                address,
                start,
                "a register access completes in its first access-phase cycle"
                ));
      return;
    end
    table_accesses++;
    if (start < init) late = cycle != init + 3;
    else late = cycle < start + 3 || cycle > start + 4 || (cycle - init) % 2 != 1;
    if (late)
      tb_fail($sformatf(
              "cycle=%0d flow-table %s of flow %0d from cycle %0d completes outside %s",
              cycle,
              write ? "write" : "read",
              index,
              start,
              (start < init) ? $sformatf(
                  "cycle %0d", init + 3
              ) : "a + 3 or a + 4 in the second cycle of a slot"
              ));
  endfunction

  // Forget everything at reset
  function automatic void restart();
    model.reset();
    pool.forget();
    foreach (flow_fifo[f]) begin
      foreach (flow_fifo[f][i]) begin
        barred[0][flow_fifo[f][i]] = 0;
        barred[1][flow_fifo[f][i]] = 0;
      end
      flow_fifo[f].delete();
    end
    enq_last = 0;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (i_enq_ready || i_tx_valid || i_disc_valid || i_pready)
        tb_fail($sformatf(
                "ready or valid high during reset (enq_ready=%0b tx_valid=%0b %s",
                i_enq_ready,
                i_tx_valid,
                $sformatf(
                    "disc_valid=%0b pready=%0b)", i_disc_valid, i_pready
                )
                ));
      if (!in_reset) begin
        resets++;
        restart();
      end
      in_reset = 1;
      apb_start = -1;
      cycle = 0;
      last_progress = 0;
    end else begin
      in_reset = 0;

      // Outputs during the initialization sweep
      if (cycle < longint'(model.init_cycles) && (i_enq_ready || i_tx_valid || i_disc_valid))
        tb_fail($sformatf("cycle=%0d ready or valid high during the initialization sweep", cycle));

      // Enqueue ready rules
      if (i_enq_ready) begin
        if (!model.enable)
          tb_fail($sformatf("cycle=%0d o_enq_ready high with ENABLE clear", cycle));
        if (enq_last)
          tb_fail($sformatf(
                  "cycle=%0d o_enq_ready high after a transfer in the previous cycle", cycle));
        if (model.input_full())
          tb_fail($sformatf(
                  "cycle=%0d o_enq_ready high with %0d descriptors in the input queue",
                  cycle,
                  model.input_queue.size()
                  ));
      end

      // Enqueue transfer
      enq_last = i_enq_valid && i_enq_ready;
      if (enq_last) begin
        model.enqueue(cycle, i_enq_flow, i_enq_length, i_enq_handle);
        if (model.input_queue[$].reason == 3'(REASON_NONE))
          flow_fifo[i_enq_flow].push_back(i_enq_handle);
        enq_count++;
        last_progress = cycle;
        last_enqueue  = cycle;
        if (trace)
          $display(
              "cycle %0d enqueue flow=%0d length=%0d handle=0x%05h reason=%0d",
              cycle,
              i_enq_flow,
              i_enq_length,
              i_enq_handle,
              model.input_queue[$].reason
          );
      end

      // Output timing before this cycle's transfers
      check_output_timing("transmit", i_tx_valid,
                          model.tx_expected.size() != 0 ? model.tx_expected[0] : '0,
                          model.tx_expected.size() != 0);
      check_output_timing("discard", i_disc_valid,
                          model.disc_expected.size() != 0 ? model.disc_expected[0] : '0,
                          model.disc_expected.size() != 0);

      // Transmit transfer
      if (i_tx_valid && i_tx_ready) begin
        if (trace)
          $display(
              "cycle %0d transmit %s",
              cycle,
              port_text(
                  i_tx_handle, i_tx_length, i_tx_flow, i_tx_class, 3'(REASON_NONE)
              )
          );
        if (model.tx_expected.size() == 0)
          mismatch("transmit", "no transmit", port_text(
                   i_tx_handle, i_tx_length, i_tx_flow, i_tx_class, 3'(REASON_NONE)));
        else if (model.tx_expected[0].handle != i_tx_handle ||
                 model.tx_expected[0].length != i_tx_length ||
                 model.tx_expected[0].flow != i_tx_flow ||
                 model.tx_expected[0].class_id != i_tx_class)
          mismatch("transmit", model_text(model.tx_expected[0]), port_text(
                   i_tx_handle, i_tx_length, i_tx_flow, i_tx_class, 3'(REASON_NONE)));
        void'(model.tx_expected.pop_front());
        model.tx_transfer(cycle);
        check_leave(i_tx_handle, i_tx_flow, 1, 0);
        if (keep_log) tx_log.push_back(i_tx_handle);
        tx_count++;
        last_progress = cycle;
      end

      // Discard transfer
      if (i_disc_valid && i_disc_ready) begin
        if (trace)
          $display(
              "cycle %0d discard %s",
              cycle,
              port_text(
                  i_disc_handle, i_disc_length, i_disc_flow, i_disc_class, i_disc_reason
              )
          );
        if (model.disc_expected.size() == 0)
          mismatch("discard", "no discard", port_text(
                   i_disc_handle, i_disc_length, i_disc_flow, i_disc_class, i_disc_reason));
        else if (model.disc_expected[0].handle != i_disc_handle ||
                 model.disc_expected[0].length != i_disc_length ||
                 model.disc_expected[0].flow != i_disc_flow ||
                 model.disc_expected[0].class_id != i_disc_class ||
                 model.disc_expected[0].reason != i_disc_reason)
          mismatch("discard", model_text(model.disc_expected[0]), port_text(
                   i_disc_handle, i_disc_length, i_disc_flow, i_disc_class, i_disc_reason));
        void'(model.disc_expected.pop_front());
        model.disc_transfer(cycle);
        check_leave(i_disc_handle, i_disc_flow, i_disc_reason <= 3'(REASON_PUSHOUT_THRESHOLD), 1);
        disc_count++;
        reason_count[i_disc_reason]++;
        last_progress = cycle;
      end

      // APB access that completes
      if (i_psel && i_penable && !i_pready && i_pslverr)
        tb_fail($sformatf("cycle=%0d o_pslverr high without o_pready", cycle));
      if (i_psel && i_penable && apb_start < 0) apb_start = cycle;
      if (i_psel && i_penable && i_pready) begin
        check_apb_timing(i_paddr, i_pwrite, apb_start);
        apb_start = -1;
        if (i_pwrite) begin
          bit refuse;
          int unsigned index;
          refuse = model.apb_write(cycle, i_paddr, i_pwdata, i_pstrb);
          if (refuse != i_pslverr)
            mismatch($sformatf("APB write 0x%05h=0x%08h strobe 0x%h", i_paddr, i_pwdata, i_pstrb),
                     $sformatf("PSLVERR=%0b", refuse), $sformatf("PSLVERR=%0b", i_pslverr));
          if (!refuse && model.decode(i_paddr, index) == REG_FLOW) refresh_flow_order(index, cycle);
          write_count++;
        end else begin
          string expected;
          if (!model.apb_read(cycle, i_paddr, i_prdata, i_pslverr, expected))
            mismatch($sformatf("APB read 0x%05h", i_paddr), expected, $sformatf(
                     "0x%08h PSLVERR=%0b", i_prdata, i_pslverr));
          read_count++;
        end
        last_progress = cycle;
      end

      // Step the slot that starts in the next cycle
      if (cycle + 1 == model.next_slot_cycle()) begin
        model.step_slot();
        if (model.error_text != "") tb_fail($sformatf("cycle=%0d %s", cycle, model.error_text));
      end
      cycle++;
    end
  end

  // Handshakes on the output streams
  tx_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tx_valid && !i_tx_ready |=> i_tx_valid &&
      $stable(
      {i_tx_handle, i_tx_length, i_tx_flow, i_tx_class}
  ))
  else
    tb_fail($sformatf("cycle=%0d transmit valid dropped or payload changed before ready", cycle));

  disc_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_disc_valid && !i_disc_ready |=> i_disc_valid &&
      $stable(
      {i_disc_handle, i_disc_length, i_disc_flow, i_disc_class, i_disc_reason}
  ))
  else tb_fail($sformatf("cycle=%0d discard valid dropped or payload changed before ready", cycle));

  enq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq_valid && !i_enq_ready |=> i_enq_valid &&
      $stable(
      {i_enq_flow, i_enq_length, i_enq_handle}
  ))
  else tb_fail($sformatf("cycle=%0d enqueue valid dropped or payload changed before ready", cycle));

  apb_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && !(i_penable && i_pready) |=> i_psel &&
      $stable(
      {i_pwrite, i_paddr, i_pwdata, i_pstrb}
  ))
  else tb_fail($sformatf("cycle=%0d APB request changed before completion", cycle));

endmodule

// Slushy-QM register header test

// Register map as sw/sqm_regs.h gives it
import "DPI-C" function void sqm_header_configure(
  input int flows,
  input int cells,
  input int delay_classes,
  input int buckets
);
import "DPI-C" function int sqm_header_register_count();
import "DPI-C" function string sqm_header_name(input int index);
import "DPI-C" function int sqm_header_class(input int index);
import "DPI-C" function int unsigned sqm_header_address(input int index);
import "DPI-C" function int sqm_header_access(input int index);
import "DPI-C" function int unsigned sqm_header_reset(input int index);
import "DPI-C" function int unsigned sqm_header_writable(input int index);
import "DPI-C" function int sqm_header_access_ro();
import "DPI-C" function int sqm_header_access_rw();
import "DPI-C" function int sqm_header_access_ro_w1c();
import "DPI-C" function int unsigned sqm_header_init_done_mask();
import "DPI-C" function int unsigned sqm_header_error_mask();
import "DPI-C" function int unsigned sqm_header_enable_mask();
import "DPI-C" function int unsigned sqm_header_flow_address(input int flow);
import "DPI-C" function int unsigned sqm_header_flow_reset();
import "DPI-C" function int unsigned sqm_header_flow_value(
  input int enable,
  input int class_id,
  input int unsigned weight
);
import "DPI-C" function int sqm_header_flow_enable(input int unsigned word);
import "DPI-C" function int sqm_header_flow_class(input int unsigned word);
import "DPI-C" function int unsigned sqm_header_flow_weight(input int unsigned word);
import "DPI-C" function int sqm_header_reason(input int index);

function automatic string header_label(int index);
  if (sqm_header_class(index) < 0) return sqm_header_name(index);
  return $sformatf("%s[%0d]", sqm_header_name(index), sqm_header_class(index));
endfunction

// Compare the testbench's own addresses and reason codes with the header
task automatic check_header_constants();
  logic [17:0] testbench_address;
  int unsigned reasons[5];
  reasons = '{
      REASON_PUSHOUT_FULL,
      REASON_PUSHOUT_THRESHOLD,
      REASON_UNKNOWN_FLOW,
      REASON_DISABLED_FLOW,
      REASON_BAD_LENGTH
  };
  for (int index = 0; index < sqm_header_register_count(); index++) begin
    if (sqm_header_class(index) > 0) continue;
    case (sqm_header_name(
        index
    ))
      "ID": testbench_address = ADDR_ID;
      "CTRL": testbench_address = ADDR_CTRL;
      "STATUS": testbench_address = ADDR_STATUS;
      "PARAMS": testbench_address = ADDR_PARAMS;
      "THRESHOLD": testbench_address = ADDR_THRESHOLD;
      "TARGET_RATIO": testbench_address = ADDR_TARGET_RATIO;
      "CYCLE": testbench_address = ADDR_CYCLE;
      "OCCUPANCY": testbench_address = ADDR_OCCUPANCY;
      "HIGH_CELLS": testbench_address = ADDR_HIGH_CELLS;
      "DISCARD_COUNT": testbench_address = ADDR_DISCARD_COUNT;
      "LOSS_WEIGHT": testbench_address = ADDR_LOSS_WEIGHT;
      "DISCARD_UNKNOWN": testbench_address = ADDR_DISCARD_UNKNOWN;
      "METER": testbench_address = ADDR_METER;
      "DEFICIT": testbench_address = ADDR_DEFICIT;
      "DELAY_BOUND": testbench_address = ADDR_DELAY_BOUND;
      "BUCKET_SHIFT": testbench_address = ADDR_BUCKET_SHIFT;
      "ADMITTED": testbench_address = ADDR_COUNTERS;
      "TRANSMITTED": testbench_address = ADDR_COUNTERS + 4;
      "PUSHED_OUT": testbench_address = ADDR_COUNTERS + 8;
      "DISCARD_DISABLED": testbench_address = ADDR_COUNTERS + 12;
      "DISCARD_LENGTH": testbench_address = ADDR_COUNTERS + 16;
      default:
      tb_fail($sformatf("header register %s is not in the testbench", header_label(index)));
    endcase
    if (32'(testbench_address) != sqm_header_address(index))
      tb_fail($sformatf(
              "%s at 0x%05h in the header, 0x%05h in the testbench",
              header_label(
                  index
              ),
              sqm_header_address(
                  index
              ),
              testbench_address
              ));
  end
  if (sqm_header_flow_address(0) != 32'(ADDR_FLOW))
    tb_fail($sformatf(
            "FLOW[0] at 0x%05h in the header, 0x%05h in the testbench",
            sqm_header_flow_address(
                0
            ),
            ADDR_FLOW
            ));
  foreach (reasons[i])
    if (sqm_header_reason(i) != int'(reasons[i]))
      tb_fail($sformatf(
              "discard reason %0d is %0d in the header, %0d in the model",
              i,
              sqm_header_reason(
                  i
              ),
              reasons[i]
              ));
endtask

// Read one register at its header address; the scoreboard also checks the data
task automatic header_read(int index, output logic [31:0] data);
  bit slverr;
  u_apb.read(18'(sqm_header_address(index)), data, slverr);
  if (slverr) tb_fail($sformatf("read of %s returned PSLVERR", header_label(index)));
endtask

// Clear the sticky error bit through the header's mask
task automatic header_clear_error();
  logic [31:0] data;
  bit slverr;
  u_apb.write(ADDR_STATUS, sqm_header_error_mask(), slverr);
  if (slverr) tb_fail("write one to STATUS.ERROR refused");
  wait_cycles(8);
  read_reg(ADDR_STATUS, data);
  if ((data & sqm_header_error_mask()) != 0) tb_fail("STATUS.ERROR still set after write one");
endtask

// Check the reset value of every register, reading during the sweep
task automatic check_header_resets();
  logic [31:0] data;
  longint lag;
  for (int index = 0; index < sqm_header_register_count(); index++) begin
    if (now_cycle() + 8 >= longint'(INIT_CYCLES))
      tb_fail($sformatf(
              "cycle=%0d the sweep ended before %s was read", now_cycle(), header_label(index)));
    header_read(index, data);

    // The cycle counter has counted from its reset value since the reset
    if (sqm_header_name(index) == "CYCLE") begin
      lag = now_cycle() - longint'(data - sqm_header_reset(index));
      if (lag < 0 || lag > 8)
        tb_fail($sformatf(
                "CYCLE reads 0x%08h in cycle %0d, reset value 0x%08h",
                data,
                now_cycle(),
                sqm_header_reset(
                    index
                )
                ));
      continue;
    end
    if (data != sqm_header_reset(index))
      tb_fail($sformatf(
              "%s at 0x%05h reads 0x%08h after reset, header reset value 0x%08h",
              header_label(
                  index
              ),
              sqm_header_address(
                  index
              ),
              data,
              sqm_header_reset(
                  index
              )
              ));
  end
  tb_note($sformatf("%0d registers read at their reset values", sqm_header_register_count()));
endtask

// Check the access type of every register by a write and a read back
task automatic check_header_access();
  logic [31:0] data;
  logic [31:0] written;
  logic [31:0] kept;
  bit slverr;
  int unsigned counts[3];
  counts = '{0, 0, 0};
  for (int index = 0; index < sqm_header_register_count(); index++) begin
    if (sqm_header_access(index) == sqm_header_access_ro()) begin
      written = ~sqm_header_reset(index);
      u_apb.write(18'(sqm_header_address(index)), written, slverr);
      if (!slverr) tb_fail($sformatf("write to read-only %s accepted", header_label(index)));
      wait_cycles(8);
      read_reg(ADDR_STATUS, data);
      if ((data & sqm_header_error_mask()) == 0)
        tb_fail($sformatf("refused write to %s left STATUS.ERROR clear", header_label(index)));
      header_clear_error();
      header_read(index, data);
      if (data != sqm_header_reset(index))
        tb_fail($sformatf(
                "read-only %s changed to 0x%08h by a refused write", header_label(index), data));
      counts[0]++;
    end else if (sqm_header_access(index) == sqm_header_access_rw()) begin
      // Flip every bit of the field masks
      kept = ~sqm_header_reset(index) & sqm_header_writable(index);
      written = kept;
      u_apb.write(18'(sqm_header_address(index)), written, slverr);
      if (slverr) tb_fail($sformatf("write of 0x%08h to %s refused", written, header_label(index)));
      header_read(index, data);
      if (sqm_header_name(index) != "CYCLE" && data != kept)
        tb_fail($sformatf(
                "%s reads 0x%08h after a write of 0x%08h, header mask 0x%08h",
                header_label(
                    index
                ),
                data,
                written,
                sqm_header_writable(
                    index
                )
                ));
      write_ok(18'(sqm_header_address(index)), sqm_header_reset(index));
      counts[1]++;
    end else if (sqm_header_access(index) == sqm_header_access_ro_w1c()) begin
      // Set the sticky bit by a refused write, then clear it with all ones
      write_refused(ADDR_ID, 0, "read-only");
      wait_cycles(8);
      header_read(index, data);
      if ((data & sqm_header_writable(index)) != sqm_header_writable(index))
        tb_fail($sformatf("%s reads 0x%08h after a refused write", header_label(index), data));
      u_apb.write(18'(sqm_header_address(index)), 32'hFFFF_FFFF, slverr);
      if (slverr) tb_fail($sformatf("write of ones to %s refused", header_label(index)));
      wait_cycles(8);
      header_read(index, data);
      if ((data & ~sqm_header_init_done_mask()) != 0)
        tb_fail($sformatf("%s reads 0x%08h after a write of ones", header_label(index), data));
      counts[2]++;
    end else begin
      tb_fail($sformatf("%s has access type %0d", header_label(index), sqm_header_access(index)));
    end
  end
  tb_note($sformatf(
          "access types checked: %0d read-only, %0d read-write, %0d with write-one-to-clear bits",
          counts[0],
          counts[1],
          counts[2]
          ));
endtask

// Write a flow entry through the header's field macros and read it back
task automatic check_header_flow(int unsigned flow, int unsigned class_id, int unsigned weight);
  logic [31:0] word;
  logic [31:0] data;
  bit slverr;
  word = sqm_header_flow_value(1, class_id, weight);
  if (word != flow_word(1, class_id, weight))
    tb_fail($sformatf(
            "header flow entry 0x%08h, testbench entry 0x%08h", word, flow_word(1, class_id, weight)
            ));
  u_apb.write(18'(sqm_header_flow_address(flow)), word, slverr);
  if (slverr) tb_fail($sformatf("flow %0d write of 0x%08h refused", flow, word));
  u_apb.read(18'(sqm_header_flow_address(flow)), data, slverr);
  if (slverr || data != word)
    tb_fail($sformatf("flow %0d reads 0x%08h, written 0x%08h", flow, data, word));
  if (sqm_header_flow_enable(
          data
      ) != 1 || sqm_header_flow_class(
          data
      ) != int'(class_id) || sqm_header_flow_weight(
          data
      ) != weight)
    tb_fail($sformatf(
            "flow %0d fields read back as enable %0d class %0d weight %0d",
            flow,
            sqm_header_flow_enable(
                data
            ),
            sqm_header_flow_class(
                data
            ),
            sqm_header_flow_weight(
                data
            )
            ));
endtask

task automatic test_register_header();  /*verilator no_inline_task*/
  logic [31:0] data;
  int unsigned flows[$];
  int unsigned classes[$];
  int unsigned weight;
  bit slverr;
  sqm_header_configure(NUM_FLOWS, NUM_CELLS, NUM_DELAY_CLASSES, BUCKETS_PER_ZONE);
  if (sqm_header_register_count() != 12 + 9 * NUM_CLASSES)
    tb_fail($sformatf("header lists %0d registers", sqm_header_register_count()));
  check_header_constants();

  // Reset values and access types during the sweep
  check_header_resets();
  check_header_access();

  // Status and flow entries after the sweep
  wait_init();
  read_reg(ADDR_STATUS, data);
  if (data != sqm_header_init_done_mask())
    tb_fail($sformatf("STATUS reads 0x%08h after the sweep", data));
  flows = {0, NUM_FLOWS - 1, 1 + $urandom % (NUM_FLOWS - 2)};
  foreach (flows[i]) begin
    u_apb.read(18'(sqm_header_flow_address(flows[i])), data, slverr);
    if (slverr || data != sqm_header_flow_reset())
      tb_fail($sformatf("flow %0d reads 0x%08h after the sweep", flows[i], data));
  end
  tb_note("flow entries read at their reset value");

  // Entries written through the field macros carry traffic in their classes
  classes = {NUM_CLASSES - 1, 0, 1 + $urandom % (NUM_CLASSES - 1)};
  foreach (flows[i]) begin
    weight = 1 + $urandom % weight_limit(20);
    check_header_flow(flows[i], classes[i], weight);
    tb_note(
        $sformatf(
        "flow %0d written through the header: class %0d, weight %0d", flows[i], classes[i], weight
        ));
  end
  write_ok(ADDR_CTRL, sqm_header_enable_mask());
  foreach (flows[i]) for (int unsigned n = 0; n < 4; n++) u_fabric.send_any(flows[i], 64 + 300 * n);
  finish_test();
endtask

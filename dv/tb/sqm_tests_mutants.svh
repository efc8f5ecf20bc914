// Slushy-QM tests for surviving mutants

// Lower a bucket shift once the class has no enabled flow left
task automatic test_shift_after_disable();  /*verilator no_inline_task*/
  int unsigned flow_a;
  int unsigned flow_b;
  logic [31:0] data;
  wait_init();
  write_ok(ADDR_CTRL, 1);
  flow_a = fresh_flow();
  flow_b = fresh_flow();

  // Enable two flows in class 0, which holds the shift of class 0
  write_ok(ADDR_FLOW + 18'(4 * flow_a), flow_word(1, 0, 256));
  write_ok(ADDR_FLOW + 18'(4 * flow_b), flow_word(1, 0, 256));
  write_refused(ADDR_BUCKET_SHIFT + 0, 19, "lower shift with two enabled flows");
  write_ok(ADDR_BUCKET_SHIFT + 0, 21);

  // Disable one flow and move the other to class 1
  write_ok(ADDR_FLOW + 18'(4 * flow_a), flow_word(0, 0, 256));
  write_refused(ADDR_BUCKET_SHIFT + 0, 19, "lower shift with one enabled flow");
  write_ok(ADDR_FLOW + 18'(4 * flow_b), flow_word(1, 1, 256));
  tb_note("class 0 has no enabled flow left");

  // Lower the shift of the emptied class, but not of class 1
  write_ok(ADDR_BUCKET_SHIFT + 0, 16);
  write_refused(ADDR_BUCKET_SHIFT + 8, 19, "lower shift of class 1 with the moved flow");
  read_reg(ADDR_BUCKET_SHIFT + 0, data);
  if (data != 16) tb_fail($sformatf("BUCKET_SHIFT[0] reads %0d after a write of 16", data));

  // Disable the moved flow, then lower the shift of class 1
  write_ok(ADDR_FLOW + 18'(4 * flow_b), flow_word(0, 1, 256));
  write_ok(ADDR_BUCKET_SHIFT + 8, 14);
  read_reg(ADDR_BUCKET_SHIFT + 8, data);
  if (data != 14) tb_fail($sformatf("BUCKET_SHIFT[1] reads %0d after a write of 14", data));

  // Enable a flow again and send traffic on the lowered shift
  write_ok(ADDR_FLOW + 18'(4 * flow_a), flow_word(1, 0, 256));
  write_refused(ADDR_BUCKET_SHIFT + 0, 15, "lower shift after the flow is enabled again");
  for (int unsigned i = 0; i < 16; i++) u_fabric.send_any(flow_a, 64 + 64 * i);
  finish_test();
endtask

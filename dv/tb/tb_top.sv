module tb_top;
  import tu_pkg::*;
  import tu_tb_pkg::*;
  import tu_tests_pkg::*;

  logic clk;
  tu_env test_env;

  tu_tb_if bus (.clk_i(clk));

  tu_tm dut (
      .clk_i         (clk),
      .rst_ni        (bus.rst_ni),
      .s_axis_tvalid (bus.s_axis_tvalid),
      .s_axis_tready (bus.s_axis_tready),
      .s_axis_tdata  (bus.s_axis_tdata),
      .s_axis_tlast  (bus.s_axis_tlast),
      .deq_valid_o   (bus.deq_valid_o),
      .deq_port_o    (bus.deq_port_o),
      .deq_handle_o  (bus.deq_handle_o),
      .deq_length_o  (bus.deq_length_o),
      .deq_queue_o   (bus.deq_queue_o),
      .deq_color_o   (bus.deq_color_o),
      .deq_discard_o (bus.deq_discard_o),
      .deq_reason_o  (bus.deq_reason_o),
      .credit_valid_i(bus.credit_valid_i),
      .credit_port_i (bus.credit_port_i),
      .credit_bytes_i(bus.credit_bytes_i),
      .credit_ready_o(bus.credit_ready_o),
      .pause_i       (bus.pause_i),
      .psel_i        (bus.psel_i),
      .penable_i     (bus.penable_i),
      .pwrite_i      (bus.pwrite_i),
      .pprot_i       (bus.pprot_i),
      .paddr_i       (bus.paddr_i),
      .pwdata_i      (bus.pwdata_i),
      .pstrb_i       (bus.pstrb_i),
      .prdata_o      (bus.prdata_o),
      .pready_o      (bus.pready_o),
      .pslverr_o     (bus.pslverr_o)
  );

  // The outcome of every decision slot is an internal net of the top, read here
  // for measurement only. No check depends on it.
  assign bus.slot_outcome = dut.slot_outcome;
  assign bus.slot_outcome_valid = dut.slot_outcome_valid;

  // 400 MHz
  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  // Monitors sample on the rising edge and drivers change inputs on the falling edge.
  always @(posedge clk) if (test_env != null) test_env.sample();
  always @(negedge clk) if (test_env != null) test_env.drive();

  initial begin
    string name;
    string seed_name;
    int failures;
    tu_tests tests;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("SEED=%s", seed_name)) seed_name = name;
    test_env = new(bus, seed_name);
    tests = new();
    #0.5 bus.rst_ni = 1'b0;

    fork
      tests.run_test(name, test_env);
      test_env.watchdog();
    join_any

    failures = test_env.finish(name) + tu_tb_error_count();
    if (failures == 0) begin
      $display("TEST %s PASSED", name);
      $finish;
    end else begin
      $display("TEST %s FAILED (%0d errors)", name, failures);
      tu_tb_exit(1);
    end
  end

endmodule

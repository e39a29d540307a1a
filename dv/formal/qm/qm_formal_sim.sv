// Random run of the queue-manager proof harness under Verilator, so its checks also run in simulation.
module qm_formal_sim;
  import tu_pkg::*;

  localparam int unsigned Cycles = 400000;
  localparam int unsigned PhaseLength = 400;
  localparam int unsigned NumSimClasses = 8;  // classes 4 to 7 are drawn too, and refused

  logic         clk;
  logic         enq_go;
  class_t       enq_class;
  logic   [1:0] enq_length;
  logic   [3:0] enq_handle;
  logic   [1:0] enq_color;
  logic         s3_go;
  logic         send_go;
  class_t       send_class;
  logic         squash_go;
  logic         kill_go;
  logic         send_port;

  qm_formal_tb u_harness (
      .clk_i     (clk),
      .enq_go    (enq_go),
      .enq_class (enq_class),
      .enq_length(enq_length),
      .enq_handle(enq_handle),
      .enq_color (enq_color),
      .s3_go     (s3_go),
      .send_go   (send_go),
      .send_class(send_class),
      .squash_go (squash_go),
      .kill_go   (kill_go),
      .send_port (send_port)
  );

  // STIMULUS
  // Fill and drain periods alternate, so the lists reach full and empty often.
  int unsigned seed;
  int unsigned sends;
  int unsigned full_cycles;
  int unsigned appends_behind;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    clk = 1'b0;
    sends = 0;
    full_cycles = 0;
    appends_behind = 0;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      logic filling;
      filling = (cycle / PhaseLength) % 2 == 0;
      enq_go = $urandom_range(9) < (filling ? 8 : 2);
      enq_class = class_t'($urandom_range(NumSimClasses - 1));
      enq_length = 2'($urandom());
      enq_handle = 4'($urandom());
      enq_color = 2'($urandom());
      s3_go = $urandom_range(9) < 9;
      send_go = $urandom_range(9) < (filling ? 3 : 9);
      send_class = class_t'($urandom_range(NumSimClasses - 1));
      squash_go = $urandom_range(19) == 0;
      kill_go = $urandom_range(19) == 0;
      send_port = 1'($urandom());
      #1 clk = 1'b1;
      if (u_harness.dequeue_valid) begin
        sends++;
      end
      if (u_harness.in_use_q == 5'(TuFormalCfg.NumDescriptors)) begin
        full_cycles++;
      end
      if (u_harness.u_qm.apply_send && !u_harness.u_qm.commit_i.link_valid &&
          u_harness.u_qm.record_hit) begin
        appends_behind++;
      end
      #1 clk = 1'b0;
    end
    $display("qm harness: %0d sends, %0d cycles full, %0d appends behind a send", sends,
             full_cycles, appends_behind);
    if (sends < Cycles / 20 || full_cycles == 0 || appends_behind == 0) begin
      $display("FAIL weak traffic");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule

// Random run of the shadow batch proof harness under Verilator, so its checks also run in simulation.
module batch_formal_sim;
  import tu_pkg::*;

  localparam int unsigned Cycles = 200000;

  logic       clk;
  logic       stage_go;
  logic [3:0] stage_table;
  logic [1:0] stage_index;
  logic [1:0] stage_verdict;
  logic       commit_go;
  logic       discard_go;
  logic       init_go;
  logic       answer_go;
  logic [1:0] stale_status;

  batch_formal_tb u_harness (
      .clk_i        (clk),
      .stage_go     (stage_go),
      .stage_table  (stage_table),
      .stage_index  (stage_index),
      .stage_verdict(stage_verdict),
      .commit_go    (commit_go),
      .discard_go   (discard_go),
      .init_go      (init_go),
      .answer_go    (answer_go),
      .stale_status (stale_status)
  );

  // STIMULUS
  // Few tables and indices, so stages often replace an entry. A verdict or a write status
  // other than OK is drawn one time in eight, so most commits apply whole.
  int unsigned seed;
  int unsigned applied_full;
  int unsigned refused_at_check;
  int unsigned refused_at_write;
  int unsigned partial_full;
  int unsigned replacements;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    clk = 1'b0;
    applied_full = 0;
    refused_at_check = 0;
    refused_at_write = 0;
    partial_full = 0;
    replacements = 0;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      stage_go = $urandom_range(3) != 0;
      stage_table = 4'($urandom_range(1));
      stage_index = 2'($urandom());
      stage_verdict = $urandom_range(7) == 0 ? 2'($urandom_range(3, 1)) : 2'd0;
      commit_go = $urandom_range(5) == 0;
      discard_go = $urandom_range(29) == 0;
      init_go = cycle > 20;
      answer_go = $urandom_range(2) != 0;
      stale_status = $urandom_range(7) == 0 ? 2'($urandom_range(3, 1)) : 2'd0;
      #1 clk = 1'b1;
      if (u_harness.stage_valid && u_harness.copy_replace) begin
        replacements++;
      end
      if (u_harness.finished) begin
        if (u_harness.result == 2'd0 && 32'(u_harness.count_q) == 3) begin
          applied_full++;
        end
        if (u_harness.result == 2'd1 && u_harness.writes_sent_q == '0) begin
          refused_at_check++;
        end
        if (u_harness.result == 2'd1 && u_harness.writes_sent_q != '0) begin
          refused_at_write++;
        end
        if (u_harness.result == 2'd2 && 32'(u_harness.count_q) == 3) begin
          partial_full++;
        end
      end
      #1 clk = 1'b0;
    end
    $display("batch harness: %0d applied full, %0d refused at a check, %0d stages replaced",
             applied_full, refused_at_check, replacements);
    $display("batch harness: %0d refused at a write, %0d partial", refused_at_write, partial_full);
    if (applied_full == 0 || replacements == 0 || refused_at_check == 0 ||
        refused_at_write == 0 || partial_full == 0) begin
      $display("FAIL weak traffic");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule

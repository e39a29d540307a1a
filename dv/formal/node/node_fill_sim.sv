// Directed run of the node list proof harness that takes the flag queue to its limit.
module node_fill_sim;

  localparam int unsigned Cycles = 120;
  localparam int unsigned QueueDepth = 8;

  logic clk;

  node_fill_tb u_fill (.clk_i(clk));

  int unsigned stale_pops;
  int unsigned wheel_sets;
  int unsigned most_taken;

  initial begin
    clk = 1'b0;
    stale_pops = 0;
    wheel_sets = 0;
    most_taken = 0;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      #1 clk = 1'b1;
      if (u_fill.u_harness.live && u_fill.u_harness.phase_q) begin
        if (u_fill.u_harness.pick_pop.pop && !u_fill.u_harness.pick_pop.held) begin
          stale_pops++;
        end
        if (u_fill.u_harness.wheel_set) begin
          wheel_sets++;
        end
      end
      if (QueueDepth - 32'(u_fill.u_harness.u_list.u_flags.free_count) > most_taken) begin
        most_taken = QueueDepth - 32'(u_fill.u_harness.u_list.u_flags.free_count);
      end
      #1 clk = 1'b0;
    end
    $display("node fill: %0d stale pops, %0d wheel sets, at most %0d queue entries taken",
             stale_pops, wheel_sets, most_taken);
    if (stale_pops < 5 || wheel_sets < 3) begin
      $display("FAIL sequence not reached");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule

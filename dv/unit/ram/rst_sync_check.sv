// Asynchronous assertion and two-edge release of tu_rst_sync at random points in the cycle.
module rst_sync_check #(
    parameter string Name = "rst_sync",
    parameter int unsigned Seed = 1,
    parameter int unsigned Trials = 20
) (
    input  logic clk_i,
    output logic done_o,
    output logic passed_o
);

  localparam real Settle = 0.05;

  logic rst_n;
  logic synced_rst_n;
  int unsigned errors;

  tu_rst_sync u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .rst_no(synced_rst_n)
  );

  task automatic expect_reset(input logic value, input string when);
    if (synced_rst_n !== value) begin
      errors++;
      if (errors <= 5) begin
        $display("%s: rst_no is %b %s at %0t", Name, synced_rst_n, when, $time);
      end
    end
  endtask

  // Waits a random part of a cycle so that no edge of rst_ni meets a clock edge.
  task automatic random_offset();
    #(real'($urandom_range(10, 80)) / 100.0);
  endtask

  initial begin
    void'($urandom(Seed));
    done_o = 1'b0;
    passed_o = 1'b0;
    errors = 0;
    rst_n = 1'b0;
    repeat (2) @(posedge clk_i);
    random_offset();
    rst_n = 1'b1;

    for (int unsigned trial = 0; trial < Trials; trial++) begin
      @(posedge clk_i);
      random_offset();
      rst_n = 1'b0;
      #Settle;
      expect_reset(1'b0, "just after rst_ni fell");

      repeat ($urandom_range(1, 4)) @(posedge clk_i);
      random_offset();
      rst_n = 1'b1;

      @(posedge clk_i);
      #Settle;
      expect_reset(1'b0, "one edge after release");
      @(posedge clk_i);
      #Settle;
      expect_reset(1'b1, "two edges after release");

      repeat ($urandom_range(
          1, 5
      )) begin
        @(posedge clk_i);
        #Settle;
        expect_reset(1'b1, "while released");
      end
    end

    passed_o = errors == 0;
    done_o   = 1'b1;
  end

endmodule

// Random push and pop on one tu_fifo against a queue, with a reset in mid-traffic.
module fifo_check #(
    parameter string Name = "fifo",
    parameter int unsigned Depth = 4,
    parameter int unsigned Seed = 1,
    parameter int unsigned Operations = 4000
) (
    input  logic clk_i,
    output logic done_o,
    output logic passed_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned PhaseLength = 64;

  typedef struct packed {
    logic [11:0] tag;
    logic [3:0]  kind;
  } entry_t;

  logic rst_n;
  logic push_valid;
  logic push_ready;
  entry_t push_data;
  logic pop_valid;
  logic pop_ready;
  entry_t pop_data;
  logic [CountWidth-1:0] count;

  tu_fifo #(
      .Depth (Depth),
      .data_t(entry_t)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  // REFERENCE
  entry_t model[$];
  int unsigned errors;
  int unsigned full_cycles;
  int unsigned empty_cycles;
  int unsigned pops;

  task automatic fail(input string message);
    errors++;
    if (errors <= 5) begin
      $display("%s: %s at %0t", Name, message, $time);
    end
  endtask

  task automatic check();
    if (count !== CountWidth'(model.size())) begin
      fail($sformatf("count %0d, expected %0d", count, model.size()));
    end
    if (push_ready !== (model.size() < Depth)) begin
      fail("push_ready wrong");
    end
    if (pop_valid !== (model.size() != 0)) begin
      fail("pop_valid wrong");
    end
    if (model.size() != 0 && pop_data !== model[0]) begin
      fail($sformatf("pop_data %h, expected %h", pop_data, model[0]));
    end
    if (model.size() == Depth) begin
      full_cycles++;
    end
    if (model.size() == 0) begin
      empty_cycles++;
    end
  endtask

  task automatic drive_random(input bit filling);
    push_valid = $urandom_range(9) < (filling ? 8 : 3);
    pop_ready  = $urandom_range(9) < (filling ? 3 : 8);
    push_data  = entry_t'($urandom());
  endtask

  initial begin
    void'($urandom(Seed));
    done_o = 1'b0;
    passed_o = 1'b0;
    errors = 0;
    full_cycles = 0;
    empty_cycles = 0;
    pops = 0;
    rst_n = 1'b0;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    push_data = '0;
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;

    for (int unsigned operation = 0; operation < Operations; operation++) begin
      @(negedge clk_i);
      check();

      // Reset between edges with traffic offered, which must leave the buffer empty.
      if (operation == Operations / 2) begin
        #0.3;
        rst_n = 1'b0;
        model.delete();
        #0.1;
        check();
        repeat (3) begin
          @(negedge clk_i);
          drive_random(1'b1);
          check();
        end
        push_valid = 1'b0;
        pop_ready = 1'b0;
        rst_n = 1'b1;
        continue;
      end

      drive_random((operation / PhaseLength) % 2 == 0);
      if (pop_valid && pop_ready) begin
        void'(model.pop_front());
        pops++;
      end
      if (push_valid && push_ready) begin
        model.push_back(push_data);
      end
    end

    @(negedge clk_i);
    check();
    push_valid = 1'b0;
    pop_ready  = 1'b0;
    if (full_cycles == 0 || empty_cycles == 0 || pops < Operations / 8) begin
      fail($sformatf("weak traffic: %0d full, %0d empty, %0d pops", full_cycles, empty_cycles, pops
           ));
    end
    passed_o = errors == 0;
    done_o   = 1'b1;
  end

endmodule

// Random traffic on one tu_ram_1rw against a plain array.
module ram_1rw_check #(
    parameter string Name = "ram_1rw",
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    parameter bit RegisterMux = 1'b0,
    parameter int unsigned Seed = 1,
    parameter int unsigned Operations = 4000
) (
    input  logic clk_i,
    output logic done_o,
    output logic passed_o
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned Latency = RegisterMux ? 2 : 1;
  localparam int unsigned Chunks = (Width + 31) / 32;
  localparam int unsigned MinimumReads = Operations / 4;

  typedef logic [Width-1:0] word_t;

  logic req;
  logic we;
  logic [AddrWidth-1:0] addr;
  word_t wdata;
  word_t rdata;

  tu_ram_1rw #(
      .Depth(Depth),
      .Width(Width),
      .RegisterMux(RegisterMux)
  ) u_dut (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // REFERENCE
  word_t reference[Depth];
  logic stage_valid[Latency];
  word_t stage_data[Latency];
  logic expected_valid;
  word_t expected;
  int unsigned errors;
  int unsigned reads;

  function automatic word_t random_word();
    word_t word = '0;
    for (int chunk = 0; chunk < Chunks; chunk++) begin
      word = Width'({word, $urandom()});
    end
    return word;
  endfunction

  // Half of the addresses fall on tile edges and the ends of the array.
  function automatic logic [AddrWidth-1:0] random_address();
    int unsigned edges[10] = '{0, 31, 32, 63, 64, 127, 128, 255, 256, Depth - 1};
    int unsigned pick;
    pick = $urandom_range(1) == 0 ? edges[$urandom_range(9)] : $urandom_range(Depth - 1);
    if (pick >= Depth) begin
      pick = Depth - 1;
    end
    return AddrWidth'(pick);
  endfunction

  // Applies the operation driven now, as the next rising edge will.
  task automatic step(input logic is_read, input word_t read_value);
    for (int stage = Latency - 1; stage > 0; stage--) begin
      stage_valid[stage] = stage_valid[stage-1];
      stage_data[stage]  = stage_data[stage-1];
    end
    stage_valid[0] = is_read;
    stage_data[0]  = read_value;
    if (stage_valid[Latency-1]) begin
      expected_valid = 1'b1;
      expected = stage_data[Latency-1];
    end
  endtask

  task automatic check();
    if (expected_valid && rdata !== expected) begin
      errors++;
      if (errors <= 5) begin
        $display("%s: read data %h, expected %h at %0t", Name, rdata, expected, $time);
      end
    end
  endtask

  initial begin
    void'($urandom(Seed));
    done_o = 1'b0;
    passed_o = 1'b0;
    errors = 0;
    reads = 0;
    expected_valid = 1'b0;
    expected = '0;
    for (int stage = 0; stage < Latency; stage++) begin
      stage_valid[stage] = 1'b0;
      stage_data[stage]  = '0;
    end
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    // FILL
    for (int unsigned index = 0; index < Depth; index++) begin
      @(negedge clk_i);
      req = 1'b1;
      we = 1'b1;
      addr = AddrWidth'(index);
      wdata = random_word();
      reference[index] = wdata;
      step(1'b0, '0);
    end

    // RANDOM TRAFFIC
    for (int unsigned operation = 0; operation < Operations; operation++) begin
      int unsigned choice;
      @(negedge clk_i);
      check();
      choice = $urandom_range(9);
      req = choice >= 2;
      we = choice >= 6;
      addr = random_address();
      wdata = random_word();
      if (req && we) begin
        reference[addr] = wdata;
        step(1'b0, '0);
      end else if (req) begin
        reads++;
        step(1'b1, reference[addr]);
      end else begin
        step(1'b0, '0);
      end
    end

    // DRAIN
    for (int unsigned cycle = 0; cycle <= Latency; cycle++) begin
      @(negedge clk_i);
      check();
      req = 1'b0;
      step(1'b0, '0);
    end

    if (reads < MinimumReads) begin
      errors++;
      $display("%s: only %0d reads", Name, reads);
    end
    passed_o = errors == 0;
    done_o   = 1'b1;
  end

endmodule

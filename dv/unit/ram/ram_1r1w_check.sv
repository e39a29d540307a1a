// Random traffic on one tu_ram_1r1w against a plain array, with masked writes and collisions.
module ram_1r1w_check #(
    parameter string Name = "ram_1r1w",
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
  localparam int unsigned MinimumCollisions = Operations / 20;

  typedef logic [Width-1:0] word_t;

  logic re;
  logic [AddrWidth-1:0] raddr;
  word_t rdata;
  logic we;
  logic [AddrWidth-1:0] waddr;
  word_t wdata;
  word_t wmask;

  tu_ram_1r1w #(
      .Depth(Depth),
      .Width(Width),
      .RegisterMux(RegisterMux)
  ) u_dut (
      .clk_i  (clk_i),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .wmask_i(wmask)
  );

  // REFERENCE
  word_t reference[Depth];
  logic stage_valid[Latency];
  word_t stage_data[Latency];
  logic expected_valid;
  word_t expected;
  int unsigned errors;
  int unsigned collisions;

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

  function automatic word_t random_mask();
    case ($urandom_range(
        3
    ))
      0: return '1;
      1: return '0;
      default: return random_word();
    endcase
  endfunction

  // Applies the operations driven now, as the next rising edge will.
  task automatic step();
    for (int stage = Latency - 1; stage > 0; stage--) begin
      stage_valid[stage] = stage_valid[stage-1];
      stage_data[stage]  = stage_data[stage-1];
    end
    stage_valid[0] = re;
    stage_data[0]  = reference[raddr];
    if (stage_valid[Latency-1]) begin
      expected_valid = 1'b1;
      expected = stage_data[Latency-1];
    end
    if (we) begin
      reference[waddr] = (reference[waddr] & ~wmask) | (wdata & wmask);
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
    collisions = 0;
    expected_valid = 1'b0;
    expected = '0;
    for (int stage = 0; stage < Latency; stage++) begin
      stage_valid[stage] = 1'b0;
      stage_data[stage]  = '0;
    end
    re = 1'b0;
    raddr = '0;
    we = 1'b0;
    waddr = '0;
    wdata = '0;
    wmask = '0;

    // FILL
    for (int unsigned index = 0; index < Depth; index++) begin
      @(negedge clk_i);
      we = 1'b1;
      waddr = AddrWidth'(index);
      wdata = random_word();
      wmask = '1;
      reference[index] = wdata;
      step();
    end

    // RANDOM TRAFFIC
    for (int unsigned operation = 0; operation < Operations; operation++) begin
      @(negedge clk_i);
      check();
      re = $urandom_range(9) >= 4;
      we = $urandom_range(9) >= 4;
      raddr = random_address();
      waddr = $urandom_range(3) == 0 ? raddr : random_address();
      wdata = random_word();
      wmask = random_mask();
      if (re && we && raddr == waddr && (wmask & (wdata ^ reference[waddr])) != '0) begin
        collisions++;
      end
      step();
    end

    // DRAIN
    for (int unsigned cycle = 0; cycle <= Latency; cycle++) begin
      @(negedge clk_i);
      check();
      re = 1'b0;
      we = 1'b0;
      step();
    end

    if (collisions < MinimumCollisions) begin
      errors++;
      $display("%s: only %0d read and write collisions", Name, collisions);
    end
    passed_o = errors == 0;
    done_o   = 1'b1;
  end

endmodule

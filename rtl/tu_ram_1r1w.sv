// One-read one-write RAM with a one-cycle read and a per-bit write mask.
module tu_ram_1r1w #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    parameter bit RegisterMux = 1'b0,  // adds a cycle of read latency
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,

    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,

    input logic                 we_i,
    input logic [AddrWidth-1:0] waddr_i,
    input logic [    Width-1:0] wdata_i,
    input logic [    Width-1:0] wmask_i
);

  logic [Width-1:0] memory_q[Depth];
  logic [Width-1:0] read_q;

  // A read and a write of the same address in one cycle return the old data.
  always_ff @(posedge clk_i) begin
    if (we_i) begin
      memory_q[waddr_i] <= (memory_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
    if (re_i) begin
      read_q <= memory_q[raddr_i];
    end
  end

  // OUTPUT STAGE
  if (RegisterMux) begin : gen_output_register
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      rdata_q <= read_q;
    end

    assign rdata_o = rdata_q;
  end else begin : gen_output_direct
    assign rdata_o = read_q;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  read_address_in_range :
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < Depth);

  write_address_in_range :
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < Depth);
`endif

endmodule

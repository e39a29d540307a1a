// One-port RAM with a one-cycle read.
module tu_ram_1rw #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    parameter bit RegisterMux = 1'b0,  // adds a cycle of read latency
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  logic [Width-1:0] memory_q[Depth];
  logic [Width-1:0] read_q;

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        memory_q[addr_i] <= wdata_i;
      end else begin
        read_q <= memory_q[addr_i];
      end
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
  address_in_range :
  assert property (@(posedge clk_i) req_i |-> 32'(addr_i) < Depth);
`endif

endmodule

// One-read one-write RAM that returns data written in the cycle of the read.
module tu_node_ram #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,

    input logic                 we_i,
    input logic [AddrWidth-1:0] waddr_i,
    input logic [    Width-1:0] wdata_i,
    input logic [    Width-1:0] wmask_i
);

  logic [Width-1:0] ram_data;
  logic bypass_q;
  logic [Width-1:0] bypass_data_q;
  logic [Width-1:0] bypass_mask_q;

  tu_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(ram_data),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .wmask_i(wmask_i)
  );

  // WRITE BYPASS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q <= 1'b0;
      bypass_data_q <= '0;
      bypass_mask_q <= '0;
    end else if (re_i) begin
      bypass_q <= we_i && waddr_i == raddr_i;
      bypass_data_q <= wdata_i;
      bypass_mask_q <= wmask_i;
    end
  end

  assign rdata_o = bypass_q ? (ram_data & ~bypass_mask_q) | (bypass_data_q & bypass_mask_q)
      : ram_data;

endmodule

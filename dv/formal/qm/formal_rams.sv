// RAM models for the proof, with the behavioral path of the shared cells and without their SVA.
module tu_ram_1rw #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    parameter bit RegisterMux = 1'b0,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  logic [Width-1:0] read_data;

  // The block names match the shared cell, so the checks in tu_qm reach the arrays by one path.
  if (1) begin : gen_behavioral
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

    assign read_data = read_q;
  end

  if (RegisterMux) begin : gen_output_register
    logic             read_done_q;
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      read_done_q <= req_i && !we_i;
      if (read_done_q) begin
        rdata_q <= read_data;
      end
    end

    assign rdata_o = rdata_q;
  end else begin : gen_output_direct
    assign rdata_o = read_data;
  end

endmodule

module tu_ram_1r1w #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    parameter bit RegisterMux = 1'b0,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic [    Width-1:0] wmask_i
);

  logic [Width-1:0] read_data;

  if (1) begin : gen_behavioral
    logic [Width-1:0] memory_q[Depth];
    logic [Width-1:0] read_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        memory_q[waddr_i] <= (memory_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end
      if (re_i) begin
        read_q <= memory_q[raddr_i];
      end
    end

    assign read_data = read_q;
  end

  if (RegisterMux) begin : gen_output_register
    logic             read_done_q;
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      read_done_q <= re_i;
      if (read_done_q) begin
        rdata_q <= read_data;
      end
    end

    assign rdata_o = rdata_q;
  end else begin : gen_output_direct
    assign rdata_o = read_data;
  end

endmodule

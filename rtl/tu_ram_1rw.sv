// One-port RAM with a read latency of one cycle, or two with RegisterMux.
module tu_ram_1rw
  import tu_macro_pkg::*;
#(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    parameter bit RegisterMux = 1'b0,  // registers the read mux, adding a cycle of latency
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

  if (use_macros(Depth, Width)) begin : gen_macros
    localparam tiling_t Tiling = choose_tiling(1'b0, Depth, Width);
    localparam int unsigned MacroDepth = OnePortMacros[Tiling.macro].depth;
    localparam int unsigned MacroWidth = OnePortMacros[Tiling.macro].width;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Rows = Tiling.rows;
    localparam int unsigned Columns = Tiling.columns;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * MacroWidth;

    logic [MacroAddrWidth+RowWidth-1:0] address;
    logic [MacroAddrWidth-1:0] macro_address;
    logic [RowWidth-1:0] row;
    logic [Rows-1:0] read_row_q;  // one-hot
    logic [PaddedWidth-1:0] write_data;
    logic [PaddedWidth-1:0] row_data[Rows];

    assign address = (MacroAddrWidth + RowWidth)'(addr_i);
    assign macro_address = address[MacroAddrWidth-1:0];
    assign row = address[MacroAddrWidth+:RowWidth];
    assign write_data = PaddedWidth'(wdata_i);

    // TILES
    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic select;

      assign select = req_i && row == RowWidth'(r);

      for (genvar c = 0; c < Columns; c++) begin : gen_column
        tu_ram_1rw_macro #(
            .Depth(MacroDepth),
            .Width(MacroWidth)
        ) u_macro (
            .clk_i  (clk_i),
            .req_i  (select),
            .we_i   (we_i),
            .addr_i (macro_address),
            .wdata_i(write_data[c*MacroWidth+:MacroWidth]),
            .rdata_o(row_data[r][c*MacroWidth+:MacroWidth])
        );
      end

      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          read_row_q[r] <= select;
        end
      end
    end

    // READ MUX
    // The row is kept one-hot so that the mux is an AND-OR tree behind the macro outputs.
    always_comb begin
      read_data = '0;
      for (int r = 0; r < Rows; r++) begin
        read_data |= row_data[r][Width-1:0] & {Width{read_row_q[r]}};
      end
    end
  end else begin : gen_behavioral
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

  // OUTPUT STAGE
  // The register loads only after a read, so the data stays put until the next read
  // lands, whatever the macros drive during writes and idle cycles.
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

`ifndef SYNTHESIS
  // ASSERTIONS
  address_in_range :
  assert property (@(posedge clk_i) req_i |-> 32'(addr_i) < Depth);
`endif

endmodule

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

  // MACRO TABLE
  // Footprints are in units of 10 nm and include the 2 um placement halo on every side.
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned x_size;
    int unsigned y_size;
  } macro_t;

  localparam int unsigned NumMacros = 3;
  localparam int unsigned Halo = 400;

  localparam macro_t Macros[NumMacros] = '{
      '{depth: 128, width: 64, x_size: 836, y_size: 3360},
      '{depth: 64, width: 64, x_size: 836, y_size: 2800},
      '{depth: 32, width: 46, x_size: 608, y_size: 1680}
  };

  // The smallest total footprint wins, and the fewer tiles on a tie.
  function automatic int unsigned choose_macro();
    longint unsigned best_cost = '1;
    int unsigned best_tiles = '1;
    int unsigned best_index = 0;
    for (int unsigned index = 0; index < NumMacros; index++) begin
      int unsigned tiles;
      int unsigned placed_x;
      int unsigned placed_y;
      longint unsigned cost;
      tiles = ((Depth + Macros[index].depth - 1) / Macros[index].depth) *
          ((Width + Macros[index].width - 1) / Macros[index].width);
      placed_x = Macros[index].x_size + 2 * Halo;
      placed_y = Macros[index].y_size + 2 * Halo;
      cost = 64'(tiles) * 64'(placed_x) * 64'(placed_y);
      if (cost < best_cost || (cost == best_cost && tiles < best_tiles)) begin
        best_cost  = cost;
        best_tiles = tiles;
        best_index = index;
      end
    end
    return best_index;
  endfunction

  // A read and a write of the same address in one cycle return the old data.
  logic [Width-1:0] read_data;

`ifdef TU_ASAP7_MACROS
  localparam bit UseMacros = Depth * Width > 4096;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : gen_macros
    localparam int unsigned Chosen = choose_macro();
    localparam int unsigned MacroDepth = Macros[Chosen].depth;
    localparam int unsigned MacroWidth = Macros[Chosen].width;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * MacroWidth;

    logic [MacroAddrWidth+RowWidth-1:0] read_address;
    logic [MacroAddrWidth+RowWidth-1:0] write_address;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row_q;
    logic [PaddedWidth-1:0] write_data;
    logic [PaddedWidth-1:0] write_mask;
    logic [PaddedWidth-1:0] row_data[Rows];

    assign read_address = (MacroAddrWidth + RowWidth)'(raddr_i);
    assign write_address = (MacroAddrWidth + RowWidth)'(waddr_i);
    assign read_row = read_address[MacroAddrWidth+:RowWidth];
    assign write_row = write_address[MacroAddrWidth+:RowWidth];
    assign write_data = PaddedWidth'(wdata_i);
    assign write_mask = PaddedWidth'(wmask_i);

    // TILES
    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic read_select;
      logic write_select;

      assign read_select  = re_i && read_row == RowWidth'(r);
      assign write_select = we_i && write_row == RowWidth'(r);

      for (genvar c = 0; c < Columns; c++) begin : gen_column
        tu_ram_1r1w_macro #(
            .Depth(MacroDepth),
            .Width(MacroWidth)
        ) u_macro (
            .clk_i  (clk_i),
            .re_i   (read_select),
            .raddr_i(read_address[MacroAddrWidth-1:0]),
            .rdata_o(row_data[r][c*MacroWidth+:MacroWidth]),
            .we_i   (write_select),
            .waddr_i(write_address[MacroAddrWidth-1:0]),
            .wdata_i(write_data[c*MacroWidth+:MacroWidth]),
            .wmask_i(write_mask[c*MacroWidth+:MacroWidth])
        );
      end
    end

    // READ MUX
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign read_data = row_data[read_row_q][Width-1:0];
  end else begin : gen_behavioral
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

  // OUTPUT STAGE
  if (RegisterMux) begin : gen_output_register
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      rdata_q <= read_data;
    end

    assign rdata_o = rdata_q;
  end else begin : gen_output_direct
    assign rdata_o = read_data;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  read_address_in_range :
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < Depth);

  write_address_in_range :
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < Depth);
`endif

endmodule

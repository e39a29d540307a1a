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

  // MACRO TABLE
  // Footprints are in units of 10 nm and include the 2 um placement halo on every side.
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned x_size;
    int unsigned y_size;
  } macro_t;

  localparam int unsigned NumMacros = 15;
  localparam int unsigned Halo = 400;

  localparam macro_t Macros[NumMacros] = '{
      '{depth: 2048, width: 39, x_size: 2033, y_size: 16660},
      '{depth: 256, width: 256, x_size: 3325, y_size: 8400},
      '{depth: 256, width: 128, x_size: 1672, y_size: 8400},
      '{depth: 256, width: 64, x_size: 1672, y_size: 4200},
      '{depth: 256, width: 34, x_size: 893, y_size: 4200},
      '{depth: 256, width: 32, x_size: 836, y_size: 4200},
      '{depth: 512, width: 8, x_size: 418, y_size: 4200},
      '{depth: 128, width: 64, x_size: 1672, y_size: 2160},
      '{depth: 64, width: 256, x_size: 3325, y_size: 4680},
      '{depth: 64, width: 28, x_size: 1463, y_size: 600},
      '{depth: 64, width: 25, x_size: 1311, y_size: 600},
      '{depth: 64, width: 22, x_size: 589, y_size: 1120},
      '{depth: 64, width: 21, x_size: 551, y_size: 1120},
      '{depth: 64, width: 20, x_size: 532, y_size: 1120},
      '{depth: 32, width: 46, x_size: 608, y_size: 1120}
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

    logic [MacroAddrWidth+RowWidth-1:0] address;
    logic [MacroAddrWidth-1:0] macro_address;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] read_row_q;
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
    end

    // READ MUX
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_row_q <= row;
      end
    end

    assign read_data = row_data[read_row_q][Width-1:0];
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
  address_in_range :
  assert property (@(posedge clk_i) req_i |-> 32'(addr_i) < Depth);
`endif

endmodule

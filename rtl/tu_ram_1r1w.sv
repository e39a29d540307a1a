// One-read one-write RAM with a per-bit write mask and a read latency of one cycle, or two with RegisterMux.
module tu_ram_1r1w
  import tu_macro_pkg::*;
#(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    parameter bit RegisterMux = 1'b0,  // registers the read mux, adding a cycle of latency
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

  // A read and a write of the same address in one cycle return the old data.
  logic [Width-1:0] read_data;

  if (use_macros(Depth, Width)) begin : gen_macros
    localparam tiling_t Tiling = choose_tiling(1'b1, Depth, Width);
    localparam int unsigned MacroDepth = TwoPortMacros[Tiling.macro].depth;
    localparam int unsigned MacroWidth = TwoPortMacros[Tiling.macro].width;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Lanes = Tiling.lanes;
    localparam int unsigned Rows = Tiling.rows;
    localparam int unsigned Columns = Tiling.columns;
    localparam int unsigned LaneWidth = (Lanes > 1) ? $clog2(Lanes) : 1;
    localparam int unsigned LaneBits = $clog2(Lanes);
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned FullWidth = LaneBits + MacroAddrWidth + RowWidth;
    localparam int unsigned PaddedWidth = Columns * MacroWidth;

    typedef logic [FullWidth-1:0] full_address_t;

    full_address_t read_address;
    full_address_t write_address;
    logic [MacroAddrWidth-1:0] read_word;
    logic [MacroAddrWidth-1:0] write_word;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] write_row;
    logic [LaneWidth-1:0] read_lane;
    logic [LaneWidth-1:0] write_lane;
    logic [Rows-1:0] read_row_q;  // one-hot
    logic [LaneWidth-1:0] read_lane_q;
    logic [PaddedWidth-1:0] write_data;
    logic [PaddedWidth-1:0] write_mask;
    logic [PaddedWidth-1:0] row_data[Rows];
    logic [PaddedWidth-1:0] word_data;

    assign read_address = FullWidth'(raddr_i);
    assign write_address = FullWidth'(waddr_i);
    assign read_word = read_address[LaneBits+:MacroAddrWidth];
    assign write_word = write_address[LaneBits+:MacroAddrWidth];
    assign read_row = read_address[LaneBits+MacroAddrWidth+:RowWidth];
    assign write_row = write_address[LaneBits+MacroAddrWidth+:RowWidth];

    if (Lanes > 1) begin : gen_lanes
      assign read_lane  = read_address[LaneWidth-1:0];
      assign write_lane = write_address[LaneWidth-1:0];
    end else begin : gen_one_lane
      assign read_lane  = '0;
      assign write_lane = '0;
    end

    // An entry is written into its own lane of the macro word, under the mask.
    always_comb begin
      write_data = '0;
      write_mask = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (write_lane == LaneWidth'(lane)) begin
          write_data[lane*Width+:Width] = wdata_i;
          write_mask[lane*Width+:Width] = wmask_i;
        end
      end
    end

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
            .raddr_i(read_word),
            .rdata_o(row_data[r][c*MacroWidth+:MacroWidth]),
            .we_i   (write_select),
            .waddr_i(write_word),
            .wdata_i(write_data[c*MacroWidth+:MacroWidth]),
            .wmask_i(write_mask[c*MacroWidth+:MacroWidth])
        );
      end

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_row_q[r] <= read_select;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_lane_q <= read_lane;
      end
    end

    // READ MUX
    // The row is kept one-hot so that the mux is an AND-OR tree behind the macro outputs.
    always_comb begin
      word_data = '0;
      for (int r = 0; r < Rows; r++) begin
        word_data |= row_data[r] & {PaddedWidth{read_row_q[r]}};
      end
      read_data = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (read_lane_q == LaneWidth'(lane)) begin
          read_data = word_data[lane*Width+:Width];
        end
      end
    end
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
  // The register loads only after a read, so the data stays put until the next read
  // lands, whatever the macros drive during writes and idle cycles.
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

`ifndef SYNTHESIS
  // ASSERTIONS
  read_address_in_range :
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < Depth);

  write_address_in_range :
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < Depth);
`endif

endmodule

// Deficit, configuration and next-pointer RAMs of one scheduling level.
module tu_node_child_ram
  import tu_pkg::*;
  import tu_node_pkg::*;
#(
    parameter  int unsigned NumChildren = 4096,
    parameter  int unsigned ConfigWidth = NodeQuantumWidth + 1,
    localparam int unsigned ChildWidth  = (NumChildren > 1) ? $clog2(NumChildren) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // DEFICIT AND CONFIGURATION, READ TOGETHER
    input  logic                       re_i,
    input  logic     [ ChildWidth-1:0] raddr_i,
    output deficit_t                   deficit_o,
    output logic     [ConfigWidth-1:0] config_o,
    input  logic                       deficit_we_i,
    input  logic     [ ChildWidth-1:0] deficit_waddr_i,
    input  deficit_t                   deficit_wdata_i,
    input  logic                       config_we_i,
    input  logic     [ ChildWidth-1:0] config_waddr_i,
    input  logic     [ConfigWidth-1:0] config_wdata_i,
    input  logic     [ConfigWidth-1:0] config_wmask_i,

    // NEXT POINTERS PER TIER, ONE COPY FOR THE LIST APPLY AND ONE FOR THE PICK
    input  logic [2:0]                 apply_link_re_i,
    input  logic [2:0][ChildWidth-1:0] apply_link_raddr_i,
    output logic [2:0][ChildWidth-1:0] apply_link_o,
    input  logic [2:0]                 pick_link_re_i,
    input  logic [2:0][ChildWidth-1:0] pick_link_raddr_i,
    output logic [2:0][ChildWidth-1:0] pick_link_o,
    input  logic [2:0]                 link_we_i,
    input  logic [2:0][ChildWidth-1:0] link_waddr_i,
    input  logic [2:0][ChildWidth-1:0] link_wdata_i
);

  tu_node_ram #(
      .Depth(NumChildren),
      .Width(DeficitWidth)
  ) u_deficit_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(deficit_o),
      .we_i   (deficit_we_i),
      .waddr_i(deficit_waddr_i),
      .wdata_i(deficit_wdata_i),
      .wmask_i('1)
  );

  tu_node_ram #(
      .Depth(NumChildren),
      .Width(ConfigWidth)
  ) u_config_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(config_o),
      .we_i   (config_we_i),
      .waddr_i(config_waddr_i),
      .wdata_i(config_wdata_i),
      .wmask_i(config_wmask_i)
  );

  for (genvar t = 0; t < 3; t++) begin : gen_link
    tu_node_ram #(
        .Depth(NumChildren),
        .Width(ChildWidth)
    ) u_apply_link_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (apply_link_re_i[t]),
        .raddr_i(apply_link_raddr_i[t]),
        .rdata_o(apply_link_o[t]),
        .we_i   (link_we_i[t]),
        .waddr_i(link_waddr_i[t]),
        .wdata_i(link_wdata_i[t]),
        .wmask_i('1)
    );

    tu_node_ram #(
        .Depth(NumChildren),
        .Width(ChildWidth)
    ) u_pick_link_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (pick_link_re_i[t]),
        .raddr_i(pick_link_raddr_i[t]),
        .rdata_o(pick_link_o[t]),
        .we_i   (link_we_i[t]),
        .waddr_i(link_waddr_i[t]),
        .wdata_i(link_wdata_i[t]),
        .wmask_i('1)
    );
  end

endmodule

// Configuration unit alone at the layout size.
module tu_cfg_layout
  import tu_pkg::*;
#(
    localparam int unsigned TableSources = 7,
    localparam int unsigned InitSources  = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [             2:0] pprot_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    input  logic [             3:0] pstrb_i,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    // UNITS
    input  logic       [ InitSources-1:0] init_done_i,
    output logic                          start_o,
    output control_t                      control_o,
    output logic                          table_req_valid_o,
    output table_req_t                    table_req_o,
    input  logic       [TableSources-1:0] table_rsp_valid_i,
    input  table_rsp_t [TableSources-1:0] table_rsp_i,
    input  logic       [    MaxPorts-1:0] credit_overflow_i
);

  tu_cfg #(
      .Cfg(TuLayoutCfg),
      .TableSources(TableSources),
      .InitSources(InitSources)
  ) u_cfg (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .pprot_i          (pprot_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .prdata_o         (prdata_o),
      .pready_o         (pready_o),
      .pslverr_o        (pslverr_o),
      .init_done_i      (init_done_i),
      .start_o          (start_o),
      .control_o        (control_o),
      .table_req_valid_o(table_req_valid_o),
      .table_req_o      (table_req_o),
      .table_rsp_valid_i(table_rsp_valid_i),
      .table_rsp_i      (table_rsp_i),
      .credit_overflow_i(credit_overflow_i)
  );

endmodule

// Turin-TM at the reduced size used for layout.
module tu_tm_layout
  import tu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ENQUEUE
    input  logic         s_axis_tvalid,
    output logic         s_axis_tready,
    input  logic [127:0] s_axis_tdata,
    input  logic         s_axis_tlast,

    // DEQUEUE
    output logic                       deq_valid_o,
    output logic [      PortWidth-1:0] deq_port_o,
    output logic [    HandleWidth-1:0] deq_handle_o,
    output logic [WireLengthWidth-1:0] deq_length_o,
    output logic [ WireQueueWidth-1:0] deq_queue_o,
    output logic [                1:0] deq_color_o,
    output logic                       deq_discard_o,
    output logic [                3:0] deq_reason_o,

    // CREDIT RETURN
    input  logic                         credit_valid_i,
    input  logic [        PortWidth-1:0] credit_port_i,
    input  logic [CreditReturnWidth-1:0] credit_bytes_i,
    output logic                         credit_ready_o,

    // PAUSE
    input logic [MaxPorts-1:0][ClassSlots-1:0] pause_i,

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
    output logic                    pslverr_o
);

  tu_tm #(
      .Cfg(TuLayoutCfg)
  ) u_tm (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .deq_valid_o(deq_valid_o),
      .deq_port_o(deq_port_o),
      .deq_handle_o(deq_handle_o),
      .deq_length_o(deq_length_o),
      .deq_queue_o(deq_queue_o),
      .deq_color_o(deq_color_o),
      .deq_discard_o(deq_discard_o),
      .deq_reason_o(deq_reason_o),
      .credit_valid_i(credit_valid_i),
      .credit_port_i(credit_port_i),
      .credit_bytes_i(credit_bytes_i),
      .credit_ready_o(credit_ready_o),
      .pause_i(pause_i),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .pprot_i(pprot_i),
      .paddr_i(paddr_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .prdata_o(prdata_o),
      .pready_o(pready_o),
      .pslverr_o(pslverr_o)
  );

endmodule

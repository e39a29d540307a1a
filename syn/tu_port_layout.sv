// Port dequeue unit alone at the layout size.
module tu_port_layout
  import tu_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // TABLE ACCESS
    input  logic       table_req_valid_i,
    input  table_req_t table_req_i,
    output logic       table_rsp_valid_o,
    output table_rsp_t table_rsp_o,

    // CREDIT RETURN
    input  logic                         credit_valid_i,
    input  logic [        PortWidth-1:0] credit_port_i,
    input  logic [CreditReturnWidth-1:0] credit_bytes_i,
    output logic                         credit_ready_o,
    output logic [         MaxPorts-1:0] credit_overflow_o,

    // PAUSE
    input  logic [MaxPorts-1:0][ClassSlots-1:0] pause_i,
    output logic [MaxPorts-1:0][ClassSlots-1:0] pause_o,

    // CREDIT CHECK AND HOLD
    input  credit_check_t                credit_check_i,
    output logic                         credit_ok_o,
    input  logic                         credit_charge_valid_i,
    input  logic                         credit_hold_valid_i,
    input  credit_hold_t                 credit_hold_i,
    input  logic          [MaxPorts-1:0] strict_arrival_i,
    output logic          [MaxPorts-1:0] port_ready_o,

    // OUTPUT BUS
    input  logic      dequeue_valid_i,
    input  dequeue_t  dequeue_i,
    input  logic      discard_valid_i,
    input  discard_t  discard_i,
    output logic      out_valid_o,
    output out_desc_t out_o
);

  // SLOT PHASE
  // The phase flop of the top is laid out with the unit, so this run times it and its
  // net.
  logic phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= ~phase_q;
    end
  end

  tu_port #(
      .Cfg(TuLayoutCfg)
  ) u_port (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .phase_i              (phase_q),
      .init_done_o          (init_done_o),
      .table_req_valid_i    (table_req_valid_i),
      .table_req_i          (table_req_i),
      .table_rsp_valid_o    (table_rsp_valid_o),
      .table_rsp_o          (table_rsp_o),
      .credit_valid_i       (credit_valid_i),
      .credit_port_i        (credit_port_i),
      .credit_bytes_i       (credit_bytes_i),
      .credit_ready_o       (credit_ready_o),
      .credit_overflow_o    (credit_overflow_o),
      .pause_i              (pause_i),
      .pause_o              (pause_o),
      .credit_check_i       (credit_check_i),
      .credit_ok_o          (credit_ok_o),
      .credit_charge_valid_i(credit_charge_valid_i),
      .credit_hold_valid_i  (credit_hold_valid_i),
      .credit_hold_i        (credit_hold_i),
      .strict_arrival_i     (strict_arrival_i),
      .port_ready_o         (port_ready_o),
      .dequeue_valid_i      (dequeue_valid_i),
      .dequeue_i            (dequeue_i),
      .discard_valid_i      (discard_valid_i),
      .discard_i            (discard_i),
      .out_valid_o          (out_valid_o),
      .out_o                (out_o)
  );

endmodule

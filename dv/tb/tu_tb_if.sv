/* verilator lint_off UNDRIVEN */  // inputs are driven through the virtual interface
/* verilator lint_off UNUSEDSIGNAL */  // outputs are read through the virtual interface
interface tu_tb_if
  import tu_pkg::*;
(
    input logic clk_i
);

  logic rst_ni;

  // ENQUEUE
  logic         s_axis_tvalid;
  logic         s_axis_tready;
  logic [127:0] s_axis_tdata;
  logic         s_axis_tlast;

  // DEQUEUE
  logic                       deq_valid_o;
  logic [PortWidth-1:0]       deq_port_o;
  logic [HandleWidth-1:0]     deq_handle_o;
  logic [WireLengthWidth-1:0] deq_length_o;
  logic [WireQueueWidth-1:0]  deq_queue_o;
  logic [1:0]                 deq_color_o;
  logic                       deq_discard_o;
  logic [3:0]                 deq_reason_o;

  // CREDIT RETURN
  logic                         credit_valid_i;
  logic [PortWidth-1:0]         credit_port_i;
  logic [CreditReturnWidth-1:0] credit_bytes_i;
  logic                         credit_ready_o;

  // PAUSE
  logic [MaxPorts-1:0][ClassSlots-1:0] pause_i;

  // APB4
  logic                    psel_i;
  logic                    penable_i;
  logic                    pwrite_i;
  logic [2:0]              pprot_i;
  logic [ApbAddrWidth-1:0] paddr_i;
  logic [ApbDataWidth-1:0] pwdata_i;
  logic [3:0]              pstrb_i;
  logic [ApbDataWidth-1:0] prdata_o;
  logic                    pready_o;
  logic                    pslverr_o;

  // MEASUREMENT HOOK
  slot_outcome_e slot_outcome;
  logic          slot_outcome_valid;

endinterface

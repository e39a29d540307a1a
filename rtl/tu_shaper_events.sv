// Event queue of one shaper level, one entry per op so that a node's events keep their order.
module tu_shaper_events
  import tu_pkg::*;
#(
    parameter level_e Level = LevelSubscriber,
    parameter int unsigned NodeWidth = 12,
    parameter int unsigned Depth = 32,
    parameter type shaper_event_t = tu_pkg::shaper_event_t,
    localparam int unsigned FillWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                          push_i,
    input logic                          pair_i,        // a CIR return, then a PIR return
    input shaper_event_e                 first_kind_i,
    input logic          [NodeWidth-1:0] node_i,
    input bound_t                        bound_i,

    output logic                          event_valid_o,
    input  logic                          event_ready_i,
    output shaper_event_t                 event_o,
    output logic          [FillWidth-1:0] count_o
);

  typedef struct packed {
    logic          second_valid;
    shaper_event_t first;
    shaper_event_t second;
  } event_pair_t;

  logic push_q;
  event_pair_t pair_q;
  event_pair_t head;
  logic head_valid;
  logic second_q;
  logic pop;
  logic push_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q <= 1'b0;
      pair_q <= '0;
    end else begin
      push_q <= push_i;
      pair_q.second_valid <= pair_i;
      pair_q.first <= '{
          kind: first_kind_i,
          level: Level,
          node: SubscriberWidth'(node_i),
          bound: bound_i
      };
      pair_q.second <= '{
          kind: ShaperPirReturn,
          level: Level,
          node: SubscriberWidth'(node_i),
          bound: bound_i
      };
    end
  end

  tu_fifo #(
      .Depth (Depth),
      .data_t(event_pair_t)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_q),
      .push_ready_o(push_ready),
      .push_data_i (pair_q),
      .pop_valid_o (head_valid),
      .pop_ready_i (pop),
      .pop_data_o  (head),
      .count_o     (count_o)
  );

  assign event_valid_o = head_valid;
  assign event_o = second_q ? head.second : head.first;
  assign pop = event_valid_o && event_ready_i && (second_q || !head.second_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
    end else if (event_valid_o && event_ready_i) begin
      second_q <= !pop;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_q |-> push_ready);

  pair_only_with_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pair_i |-> push_i);
`endif

endmodule

// Event queue of one shaper level, one entry per op so that a node's events keep their order.
module tu_shaper_events
  import tu_pkg::*;
#(
    parameter level_e Level = LevelSubscriber,
    parameter int unsigned NodeWidth = 12,
    parameter int unsigned Depth = 16,
    parameter type shaper_event_t = tu_pkg::shaper_event_t,
    localparam int unsigned BucketWidth = 54,
    localparam int unsigned ByteWidth = 24,
    localparam int unsigned FillWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                           count_i,
    input logic                                           second_i,
    input shaper_event_e                                  first_kind_i,
    input shaper_event_e                                  second_kind_i,
    input logic          [  NodeWidth-1:0]                node_i,
    input logic signed   [BucketWidth-1:0]                pir_i,
    input logic          [MarginSlots-1:0][ByteWidth-1:0] return_threshold_i,

    output logic                           event_valid_o,
    input  logic                           event_ready_i,
    output shaper_event_t                  event_o,
    output logic          [FillWidth-1:0] count_o
);

  localparam int unsigned FractionBits = 32;

  typedef logic signed [BucketWidth-1:0] bucket_t;
  typedef logic signed [ByteWidth-1:0] bytes_t;

  typedef struct packed {
    logic          second_valid;
    shaper_event_t first;
    shaper_event_t second;
  } event_pair_t;

  // Margin of a return: how many minimum packets plus overhead still fit.
  function automatic margin_t margin_of(bucket_t value,
                                        logic [MarginSlots-1:0][ByteWidth-1:0] limit);
    bytes_t  level;
    margin_t margin;
    level  = bytes_t'((value - bucket_t'(1)) >>> FractionBits);
    margin = '0;
    for (int m = 0; m < MarginSlots; m++) begin
      if (level >= bytes_t'(limit[m])) margin = margin_t'(m);
    end
    return margin;
  endfunction

  logic push_q;
  event_pair_t pair_q;
  logic margin_q;
  bucket_t pir_q;
  event_pair_t pair;
  event_pair_t head;
  logic head_valid;
  logic second_q;
  logic pop;
  logic push_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q <= 1'b0;
      pair_q <= '0;
      margin_q <= 1'b0;
      pir_q <= '0;
    end else begin
      push_q <= count_i;
      pair_q.second_valid <= second_i;
      pair_q.first <= '{
          kind: first_kind_i,
          level: Level,
          node: SubscriberWidth'(node_i),
          margin: '0
      };
      pair_q.second <= '{
          kind: second_kind_i,
          level: Level,
          node: SubscriberWidth'(node_i),
          margin: '0
      };
      margin_q <= first_kind_i == ShaperPirReturn || (second_i && second_kind_i == ShaperPirReturn);
      pir_q <= pir_i;
    end
  end

  // The margin is worked out one cycle after the op, off its registered bucket.
  always_comb begin
    pair = pair_q;
    if (margin_q) begin
      pair.first.margin  = margin_of(pir_q, return_threshold_i);
      pair.second.margin = margin_of(pir_q, return_threshold_i);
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
      .push_data_i (pair),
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

  second_only_with_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) second_i |-> count_i);
`endif

endmodule

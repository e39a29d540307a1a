// Tick divider and wrapping timestamp for lazy bucket refill.
module tu_tick #(
    parameter int unsigned TickWidth  = 16,
    parameter int unsigned MinTick    = 1,
    parameter int unsigned StampWidth = 20
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [ TickWidth-1:0] tick_i,    // cycles per tick, as configured
    output logic [ TickWidth-1:0] length_o,  // cycles per tick, as used
    output logic [StampWidth-1:0] now_o
);

  logic [ TickWidth-1:0] length;
  logic [ TickWidth-1:0] count_q;
  logic [StampWidth-1:0] now_q;

  // Short ticks are raised to the minimum, so a tick of zero never wraps the count.
  assign length = (32'(tick_i) < MinTick) ? TickWidth'(MinTick) : tick_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      now_q   <= '0;
    end else if (count_q >= length - 1'b1) begin
      count_q <= '0;
      now_q   <= now_q + 1'b1;
    end else begin
      count_q <= count_q + 1'b1;
    end
  end

  assign length_o = length;
  assign now_o    = now_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  if (MinTick < 1 || MinTick >= (1 << TickWidth)) begin : gen_min_tick_check
    $error("tu_tick needs a minimum tick from 1 to the largest tick");
  end

  length_at_least_minimum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(length) >= MinTick);

  timestamp_steps_by_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) now_q != $past(
      now_q
  ) |-> now_q == $past(
      now_q
  ) + 1'b1);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule

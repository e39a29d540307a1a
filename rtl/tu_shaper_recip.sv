// Restoring divider for floor(2^DividendLog2 / divisor), one quotient bit per cycle.
module tu_shaper_recip #(
    parameter int unsigned DivisorWidth  = 16,
    parameter int unsigned QuotientWidth = 17,
    parameter int unsigned DividendLog2  = 31
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    input  logic [ DivisorWidth-1:0] divisor_i,
    output logic                     busy_o,
    output logic                     done_o,
    output logic [QuotientWidth-1:0] quotient_o
);

  localparam int unsigned Steps = DividendLog2 + 1;
  localparam int unsigned StepWidth = $clog2(Steps + 1);
  localparam logic [StepWidth-1:0] LastStep = StepWidth'(Steps - 1);
  localparam int unsigned RemainderWidth = DivisorWidth + 1;

  logic busy_q;
  logic done_q;
  logic [StepWidth-1:0] step_q;
  logic [DivisorWidth-1:0] divisor_q;
  logic [DivisorWidth-1:0] remainder_q;
  logic [QuotientWidth-1:0] quotient_q;
  logic [RemainderWidth-1:0] trial;
  logic fits;

  // The dividend is a single one bit, brought down in the first step.
  assign trial = {remainder_q, step_q == '0};
  assign fits  = trial >= {1'b0, divisor_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      step_q <= '0;
      divisor_q <= '0;
      remainder_q <= '0;
      quotient_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i && !busy_q) begin
        busy_q <= 1'b1;
        step_q <= '0;
        divisor_q <= divisor_i;
        remainder_q <= '0;
        quotient_q <= '0;
      end else if (busy_q) begin
        remainder_q <= fits ? DivisorWidth'(trial - {1'b0, divisor_q}) : DivisorWidth'(trial);
        quotient_q <= {quotient_q[QuotientWidth-2:0], fits};
        step_q <= step_q + 1'b1;
        if (step_q == LastStep) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign quotient_o = quotient_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q);

  divisor_not_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> divisor_i != '0);

  // The caller sizes the quotient for its smallest divisor, so no set bit is shifted out.
  quotient_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> !quotient_q[QuotientWidth-1]);
`endif

endmodule

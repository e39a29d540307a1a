// Restoring divider for the shaper rate reciprocal, one quotient bit per cycle.
module tu_shaper_recip
  import tu_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           start_i,
    input  logic [ShaperMantissaWidth-1:0] mantissa_i,
    output logic                           busy_o,
    output logic                           done_o,
    output logic [   ShaperRecipWidth-1:0] recip_o
);

  // floor(2^24 / mantissa), with bit 11 of the mantissa set
  localparam int unsigned DividendWidth = 25;
  localparam int unsigned StepWidth = $clog2(DividendWidth + 1);
  localparam logic [StepWidth-1:0] LastStep = StepWidth'(DividendWidth - 1);
  localparam logic [DividendWidth-1:0] Dividend = DividendWidth'(1) << 24;
  localparam int unsigned RemainderWidth = ShaperMantissaWidth + 1;

  logic busy_q;
  logic done_q;
  logic [StepWidth-1:0] step_q;
  logic [ShaperMantissaWidth-1:0] divisor_q;
  logic [ShaperMantissaWidth-1:0] remainder_q;
  logic [ShaperRecipWidth-1:0] quotient_q;
  logic [RemainderWidth-1:0] trial;
  logic fits;

  assign trial = {remainder_q, Dividend[LastStep-step_q]};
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
        divisor_q <= mantissa_i;
        remainder_q <= '0;
        quotient_q <= '0;
      end else if (busy_q) begin
        remainder_q <= fits ? ShaperMantissaWidth'(trial - {1'b0, divisor_q})
                            : ShaperMantissaWidth'(trial);
        quotient_q <= {quotient_q[ShaperRecipWidth-2:0], fits};
        step_q <= step_q + 1'b1;
        if (step_q == LastStep) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign busy_o  = busy_q;
  assign done_o  = done_q;
  assign recip_o = quotient_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q);

  mantissa_normalized :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> mantissa_i[ShaperMantissaWidth-1]);

  // The quotient stays under 2^14 for a normalized mantissa, so no set bit is shifted out.
  quotient_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q |-> !quotient_q[ShaperRecipWidth-1]);
`endif

endmodule

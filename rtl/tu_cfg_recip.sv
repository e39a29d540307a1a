// Restoring divider for the class quantum reciprocal, one quotient bit per cycle.
module tu_cfg_recip
  import tu_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  logic [ClassQuantumWidth-1:0] quantum_i,
    output logic                         busy_o,
    output logic                         done_o,
    output logic [  ClassRecipWidth-1:0] recip_o
);

  localparam int unsigned StepWidth = $clog2(ClassRecipShift + 1);
  localparam int unsigned RemainderWidth = ClassQuantumWidth + 1;
  localparam logic [StepWidth-1:0] LastStep = StepWidth'(ClassRecipShift - 1);
  localparam int unsigned MinQuantum = 64;
  localparam int unsigned MaxQuantum = 65536;

  typedef enum logic [1:0] {
    RecipIdle,
    RecipDivide,
    RecipRound
  } recip_state_e;

  recip_state_e state_q;
  logic [StepWidth-1:0] step_q;
  logic [ClassQuantumWidth-1:0] divisor_q;
  logic [ClassQuantumWidth-1:0] remainder_q;
  logic [ClassRecipWidth-1:0] quotient_q;
  logic done_q;
  logic [RemainderWidth-1:0] trial;
  logic fits;

  // The dividend is 2^31 - 1, all ones, so every step shifts in a one.
  // ceil(2^31 / q) is then floor((2^31 - 1) / q) + 1.
  assign trial = {remainder_q, 1'b1};
  assign fits  = trial >= {1'b0, divisor_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RecipIdle;
      step_q <= '0;
      divisor_q <= '0;
      remainder_q <= '0;
      quotient_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        RecipIdle: begin
          if (start_i) begin
            state_q <= RecipDivide;
            step_q <= '0;
            divisor_q <= quantum_i;
            remainder_q <= '0;
            quotient_q <= '0;
          end
        end
        RecipDivide: begin
          remainder_q <= fits ? ClassQuantumWidth'(trial - {1'b0, divisor_q})
                              : ClassQuantumWidth'(trial);
          quotient_q <= {quotient_q[ClassRecipWidth-2:0], fits};
          step_q <= step_q + 1'b1;
          if (step_q == LastStep) begin
            state_q <= RecipRound;
          end
        end
        RecipRound: begin
          quotient_q <= quotient_q + 1'b1;
          done_q <= 1'b1;
          state_q <= RecipIdle;
        end
        default: state_q <= RecipIdle;
      endcase
    end
  end

  assign busy_o  = state_q != RecipIdle;
  assign done_o  = done_q;
  assign recip_o = quotient_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == RecipIdle);

  quantum_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> 32'(quantum_i) >= MinQuantum && 32'(quantum_i) <= MaxQuantum);

  // A quantum of at least 64 keeps the quotient under 2^25, so no set bit is shifted out.
  quotient_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == RecipDivide |-> !quotient_q[ClassRecipWidth-1]);

  remainder_below_divisor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q != RecipIdle |-> remainder_q < divisor_q);
`endif

endmodule

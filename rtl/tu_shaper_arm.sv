// Due step of a shaper wheel record, the first step at which its bucket is positive.
module tu_shaper_arm
  import tu_pkg::*;
#(
    parameter  int unsigned RecordWidth = 13,
    localparam int unsigned BucketWidth = 55
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                    arm_valid_i,
    input logic         [         RecordWidth-1:0] arm_record_i,
    input logic         [     ShaperTimeWidth-1:0] arm_stamp_i,
    input logic                                    arm_now_i,       // due at once
    input shaper_step_t                            arm_step_i,
    input logic         [ShaperStepRecipWidth-1:0] arm_recip_i,
    input logic signed  [         BucketWidth-1:0] arm_shortfall_i, // bucket below zero

    // a table write makes the node's records in flight due at once
    input  logic                   expire_pir_i,
    input  logic                   expire_cir_i,
    input  logic [RecordWidth-2:0] expire_node_i,
    output logic                   holds_pir_o,    // the expired PIR record is in flight here
    output logic                   holds_cir_o,

    output logic                       push_valid_o,
    output logic [    RecordWidth-1:0] push_record_o,
    output logic [ShaperTimeWidth-1:0] push_due_o
);

  localparam int unsigned Stages = 4;
  localparam int unsigned ScaledWidth = 31;  // exact below 2^31
  localparam int unsigned LowWidth = 16;
  localparam int unsigned RecipShift = 31;
  localparam int unsigned WaitWidth = 17;
  localparam logic [WaitWidth-1:0] MaxWait = WaitWidth'(65535);
  // A shortfall of 2^31 scaled units or more is at least 2^15 steps of refill, so a
  // record placed that far ahead is never late and is armed again at its visit.
  localparam logic [WaitWidth-1:0] FarWait = WaitWidth'(32767);

  typedef logic signed [BucketWidth-1:0] bucket_t;
  typedef logic [ShaperTimeWidth-1:0] stamp_t;

  logic valid_q[1:Stages];
  logic [RecordWidth-1:0] record_q[1:Stages];
  stamp_t stamp_q[1:Stages];
  logic now_q[1:Stages];
  logic far_q[2:Stages];
  shaper_step_t step_q[1:Stages];
  logic [ShaperStepRecipWidth-1:0] recip_q;
  bucket_t shortfall_q;
  logic [ScaledWidth-1:0] scaled_q[2:Stages];
  logic [LowWidth+ShaperStepRecipWidth-1:0] low_q;
  logic [ScaledWidth-LowWidth+ShaperStepRecipWidth-1:0] high_q;
  logic [WaitWidth-1:0] estimate_q;
  logic [WaitWidth-1:0] wait_q;
  bucket_t scaled;
  logic [ScaledWidth+ShaperStepRecipWidth-1:0] product;
  logic [WaitWidth+ShaperStepMantissaWidth-1:0] next_multiple;
  logic [WaitWidth:0] corrected;
  logic [Stages:1] expired;

  // A1 scales the shortfall by the exponent, A2 multiplies by floor(2^31 / Ms) in two
  // halves, A3 adds them, and A4 adds one when the estimate fell one short, which
  // makes the wait exact below 2^31 scaled units.
  assign scaled = shortfall_q >>> step_q[1].exponent;
  assign product = (ScaledWidth + ShaperStepRecipWidth)'(low_q) +
      ((ScaledWidth + ShaperStepRecipWidth)'(high_q) << LowWidth);
  assign next_multiple = (WaitWidth + ShaperStepMantissaWidth)'(estimate_q + 1'b1) *
      (WaitWidth + ShaperStepMantissaWidth)'(step_q[3].mantissa);
  assign corrected = (WaitWidth + 1)'(estimate_q) +
      (WaitWidth + 1)'(next_multiple <= (WaitWidth + ShaperStepMantissaWidth)'(scaled_q[3]));

  always_comb begin
    holds_pir_o = 1'b0;
    holds_cir_o = 1'b0;
    for (int k = 1; k <= Stages; k++) begin
      expired[k] = valid_q[k] && ((expire_pir_i && record_q[k] == {1'b0, expire_node_i})
          || (expire_cir_i && record_q[k] == {1'b1, expire_node_i}));
      if (expired[k]) begin
        if (record_q[k][RecordWidth-1]) holds_cir_o = 1'b1;
        else holds_pir_o = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 1; k <= Stages; k++) begin
        valid_q[k] <= 1'b0;
        record_q[k] <= '0;
        stamp_q[k] <= '0;
        now_q[k] <= 1'b0;
      end
      for (int k = 2; k <= Stages; k++) far_q[k] <= 1'b0;
      for (int k = 1; k <= Stages; k++) step_q[k] <= '0;
      recip_q <= '0;
      shortfall_q <= '0;
      for (int k = 2; k <= Stages; k++) scaled_q[k] <= '0;
      low_q <= '0;
      high_q <= '0;
      estimate_q <= '0;
      wait_q <= '0;
    end else begin
      valid_q[1] <= arm_valid_i;
      record_q[1] <= arm_record_i;
      stamp_q[1] <= arm_stamp_i;
      now_q[1] <= arm_now_i;
      step_q[1] <= arm_step_i;
      recip_q <= arm_recip_i;
      shortfall_q <= arm_shortfall_i;
      for (int k = 2; k <= Stages; k++) begin
        valid_q[k] <= valid_q[k-1];
        record_q[k] <= record_q[k-1];
        stamp_q[k] <= stamp_q[k-1];
        now_q[k] <= now_q[k-1] || expired[k-1];
      end

      // A1
      far_q[2] <= scaled >= (bucket_t'(1) <<< ScaledWidth);
      scaled_q[2] <= ScaledWidth'(scaled);
      step_q[2] <= step_q[1];
      low_q <= (LowWidth + ShaperStepRecipWidth)'(scaled[LowWidth-1:0]) *
          (LowWidth + ShaperStepRecipWidth)'(recip_q);
      high_q <= (ScaledWidth - LowWidth + ShaperStepRecipWidth)'(scaled[ScaledWidth-1:LowWidth]) *
          (ScaledWidth - LowWidth + ShaperStepRecipWidth)'(recip_q);

      // A2
      far_q[3] <= far_q[2];
      scaled_q[3] <= scaled_q[2];
      step_q[3] <= step_q[2];
      estimate_q <= WaitWidth'(product >> RecipShift);

      // A3
      far_q[4] <= far_q[3];
      scaled_q[4] <= scaled_q[3];
      step_q[4] <= step_q[3];
      if (far_q[3]) wait_q <= FarWait;
      else if (corrected >= (WaitWidth + 1)'(MaxWait)) wait_q <= MaxWait;
      else wait_q <= WaitWidth'(corrected);
    end
  end

  assign push_valid_o = valid_q[Stages];
  assign push_record_o = record_q[Stages];
  assign push_due_o    = (now_q[Stages] || expired[Stages]) ? stamp_q[Stages]
                                                            : stamp_q[Stages] + stamp_t'(wait_q) + 1'b1;

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  shortfall_not_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arm_valid_i && !arm_now_i |-> arm_shortfall_i >= 0);

  step_not_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arm_valid_i && !arm_now_i |-> arm_step_i.mantissa != '0);

  // The wait is the smallest k with (k + 1) x Ms above the scaled shortfall.
  typedef logic [WaitWidth+ShaperStepMantissaWidth:0] multiple_t;

  wait_is_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[Stages] && !now_q[Stages] && !far_q[Stages] && wait_q != MaxWait
      |-> multiple_t'(wait_q) * multiple_t'(step_q[Stages].mantissa) <= multiple_t'(scaled_q[Stages])
      && (multiple_t'(wait_q) + 1) * multiple_t'(step_q[Stages].mantissa)
      > multiple_t'(scaled_q[Stages]));
`endif

endmodule

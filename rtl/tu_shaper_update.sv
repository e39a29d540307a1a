// Wait flags, returns and wheel arming of the op that writes a shaper entry in E5.
module tu_shaper_update
  import tu_pkg::*;
(
    input logic write_i,
    input logic retry_i,         // a wheel visit dropped for a decision on its node
    input logic decision_i,
    input logic passed_i,
    input logic exam_pir_i,
    input logic exam_cir_i,
    input logic table_i,
    input logic pir_positive_i,
    input logic cir_positive_i,

    input logic pir_wait_i,
    input logic cir_wait_i,
    input logic pir_linked_i,
    input logic cir_linked_i,

    output logic pir_wait_o,
    output logic cir_wait_o,
    output logic pir_linked_o,
    output logic cir_linked_o,

    output logic          [1:0] event_count_o,  // 2 is a CIR return followed by a PIR return
    output shaper_event_e       first_kind_o,
    output logic                arm_o,
    output logic                arm_cir_o,
    output logic                arm_now_o,
    output logic                expire_pir_o,   // linked records of a rewritten node
    output logic                expire_cir_o
);

  logic pir_wait;
  logic cir_wait;
  logic pir_linked;
  logic cir_linked;
  logic arm;
  logic arm_cir;
  logic [1:0] event_count;
  shaper_event_e first_kind;

  // Each op raises at most two events and arms at most one record, so a node that
  // spends both buckets gets its CIR record when its PIR returns. A table command
  // returns nothing and expires the records instead, and a PIR return leaves a linked
  // CIR record to its own visit, so that no record outlives the wait it was armed for.
  always_comb begin
    pir_wait = pir_wait_i;
    cir_wait = cir_wait_i;
    pir_linked = pir_linked_i && !(write_i && exam_pir_i);
    cir_linked = cir_linked_i && !(write_i && exam_cir_i);
    arm = 1'b0;
    arm_cir = 1'b0;
    event_count = '0;
    first_kind = ShaperPirReturn;

    if (retry_i) begin
      arm = 1'b1;
      arm_cir = exam_cir_i;
    end else if (write_i && decision_i && passed_i) begin
      if (!cir_positive_i) cir_wait = 1'b1;
      if (!pir_positive_i && !pir_wait) begin
        pir_wait = 1'b1;
        arm = !pir_linked;
        pir_linked = 1'b1;
      end else if (!pir_wait && cir_wait && !cir_linked) begin
        arm = 1'b1;
        arm_cir = 1'b1;
        cir_linked = 1'b1;
      end
    end else if (write_i && decision_i) begin
      if (!pir_wait) begin
        pir_wait = 1'b1;
        arm = !pir_linked;
        pir_linked = 1'b1;
      end
    end else if (write_i && exam_pir_i && pir_wait && pir_positive_i) begin
      pir_wait = 1'b0;
      event_count = 2'd1;
      if (cir_wait && cir_positive_i && !cir_linked) begin
        cir_wait = 1'b0;
        event_count = 2'd2;
        first_kind = ShaperCirReturn;
      end else if (cir_wait && !cir_linked) begin
        arm = 1'b1;
        arm_cir = 1'b1;
        cir_linked = 1'b1;
      end
    end else if (write_i && (exam_pir_i || exam_cir_i || table_i) && pir_wait) begin
      arm = !pir_linked;
      pir_linked = 1'b1;
    end else if (write_i && (exam_pir_i || exam_cir_i || table_i) && cir_wait) begin
      if (cir_positive_i && !table_i) begin
        cir_wait = 1'b0;
        event_count = 2'd1;
        first_kind = ShaperCirReturn;
      end else if (!cir_linked) begin
        arm = 1'b1;
        arm_cir = 1'b1;
        cir_linked = 1'b1;
      end
    end
  end

  assign pir_wait_o = pir_wait;
  assign cir_wait_o = cir_wait;
  assign pir_linked_o = pir_linked;
  assign cir_linked_o = cir_linked;
  assign event_count_o = event_count;
  assign first_kind_o = first_kind;
  assign arm_o = arm;
  assign arm_cir_o = arm_cir;
  assign arm_now_o = retry_i;

  // A table write expires the records it finds linked, so that they come back at once
  // with the new rate instead of at their old due step.
  assign expire_pir_o = write_i && table_i && pir_linked_i && !(arm && !arm_cir);
  assign expire_cir_o = write_i && table_i && cir_linked_i && !(arm && arm_cir);

endmodule

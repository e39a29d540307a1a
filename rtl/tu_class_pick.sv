// Class choice of one decision in the first cycle of S4.
module tu_class_pick
  import tu_pkg::*;
(
    input  logic        rotate_i,
    input  logic        strict_only_i,  // strict tier of a subscriber that is not strict
    input  class_t      visit_i,
    input  class_mask_t ready_i,
    input  class_mask_t strict_i,
    input  class_mask_t cover_i,        // deficit covers the head
    input  class_mask_t fits_i,         // deficit plus one quantum covers the head
    output decision_e   kind_o,
    output class_t      class_o,
    output logic        advance_o,      // visit moves on to class_o
    output class_mask_t contender_o
);

  class_mask_t strict_ready;
  class_mask_t fitting;
  class_mask_t fitting_rotated;
  logic [2*ClassSlots-1:0] fitting_twice;
  logic [ClassWidth:0] start;
  class_t strict_class;
  class_t offset;

  assign strict_ready = ready_i & strict_i;
  assign contender_o = strict_only_i ? '0 : ready_i & ~strict_i;
  assign fitting = contender_o & fits_i;

  // HIGHEST STRICT CLASS
  always_comb begin
    strict_class = '0;
    for (int c = 0; c < ClassSlots; c++) begin
      if (strict_ready[c]) strict_class = class_t'(c);
    end
  end

  // FIRST FITTING CLASS AFTER THE VISIT
  assign fitting_twice = {fitting, fitting};
  assign start = {1'b0, visit_i} + 1'b1;
  assign fitting_rotated = fitting_twice[start+:ClassSlots];

  always_comb begin
    offset = '0;
    for (int c = ClassSlots - 1; c >= 0; c--) begin
      if (fitting_rotated[c]) offset = class_t'(c);
    end
  end

  // DECISION
  always_comb begin
    kind_o = DecIdle;
    class_o = '0;
    advance_o = 1'b0;
    if (rotate_i) begin
      kind_o = DecRotate;
    end else if (|strict_ready) begin
      kind_o  = DecSend;
      class_o = strict_class;
    end else if (contender_o[visit_i] && cover_i[visit_i]) begin
      kind_o  = DecSend;
      class_o = visit_i;
    end else if (|fitting) begin
      kind_o = DecSend;
      class_o = class_t'(start) + offset;
      advance_o = 1'b1;
    end else if (|contender_o) begin
      kind_o = DecSkip;
    end
  end

endmodule

// Adds the rounds of a skip decision to its deficits, one cycle after the decision.
module tu_class_resolve
  import tu_pkg::*;
#(
    parameter int unsigned Classes = ClassSlots,
    parameter int unsigned DeficitWidth = 17,
    parameter int unsigned RoundsWidth = 8,
    localparam type deficit_t = logic [DeficitWidth-1:0],
    localparam type rounds_t = logic [RoundsWidth-1:0],
    localparam type quantum_t = logic [ClassQuantumWidth-1:0]
) (
    input  class_t                       visit_i,      // pointer before the skip
    input  class_mask_t                  contender_i,
    input  class_mask_t                  winner_i,
    input  rounds_t     [ClassSlots-1:0] rounds_i,
    input  deficit_t    [ClassSlots-1:0] deficit_i,
    input  quantum_t    [ClassSlots-1:0] quantum_i,
    output deficit_t    [ClassSlots-1:0] deficit_o,
    output class_mask_t                  fits_o,       // one more quantum covers the head
    output rounds_t     [ClassSlots-1:0] remaining_o   // rounds still needed
);

  localparam int unsigned GainWidth = RoundsWidth + ClassQuantumWidth;

  rounds_t rounds;
  class_t winner_class;
  class_t winner_position;
  class_mask_t after;

  always_comb begin
    rounds = '0;
    winner_class = '0;
    for (int c = 0; c < ClassSlots; c++) begin
      if (winner_i[c]) begin
        rounds = rounds_i[c];
        winner_class = class_t'(c);
      end
    end
  end

  assign winner_position = winner_class - visit_i - 1'b1;

  // Classes after the winner in round order gain one round less.
  for (genvar c = 0; c < ClassSlots; c++) begin : gen_class
    class_t position;

    assign position = class_t'(c) - visit_i - 1'b1;
    assign after[c] = contender_i[c] && position > winner_position;

    if (c < Classes) begin : gen_built
      logic [GainWidth-1:0] gain;
      // verilator lint_off UNUSEDSIGNAL // a skip leaves every deficit under head plus quantum, so the top bits are zero
      logic [GainWidth-1:0] total;
      // verilator lint_on UNUSEDSIGNAL

      assign gain = GainWidth'(rounds) * GainWidth'(quantum_i[c]);
      assign total = GainWidth'(deficit_i[c]) + gain - (after[c] ? GainWidth'(quantum_i[c]) : '0);
      assign deficit_o[c] = contender_i[c] ? DeficitWidth'(total) : deficit_i[c];
    end else begin : gen_absent
      // A class that the build leaves out never contends.
      logic unused;

      assign unused = ^quantum_i[c];
      assign deficit_o[c] = deficit_i[c];
    end

    assign remaining_o[c] = rounds_i[c] - rounds + RoundsWidth'(after[c]);
    assign fits_o[c] = contender_i[c]
        && (after[c] ? rounds_i[c] <= rounds : rounds_i[c] <= rounds + 1'b1);
  end

endmodule

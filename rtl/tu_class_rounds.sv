// Rounds each DRR class needs before it covers its head, and the class that gets there first.
module tu_class_rounds
  import tu_pkg::*;
#(
    parameter int unsigned Classes = ClassSlots,
    parameter int unsigned RoundsWidth = 8,
    localparam type rounds_t = logic [RoundsWidth-1:0]
) (
    input class_t visit_i,
    input class_mask_t contender_i,
    input length_t [ClassSlots-1:0] shortfall_i,  // head less deficit, less one
    input logic [ClassSlots-1:0][ClassRecipWidth-1:0] recip_i,
    input class_mask_t known_i,  // rounds already known
    input rounds_t [ClassSlots-1:0] known_rounds_i,
    output rounds_t [ClassSlots-1:0] rounds_o,
    output class_mask_t winner_o
);

  localparam int unsigned ProductWidth = LengthWidth + ClassRecipWidth;

  class_t [ClassSlots-1:0] position;

  // ROUNDS PER CLASS
  // The reciprocal is ceil(2^31 / quantum), which gives the exact ceiling for any
  // shortfall below 2^15 because quantum times the rounding error stays under 2^31.
  for (genvar c = 0; c < ClassSlots; c++) begin : gen_class
    if (c < Classes) begin : gen_built
      // verilator lint_off UNUSEDSIGNAL // the bits below the binary point and above the rounds field are dropped
      logic [ProductWidth-1:0] product;
      // verilator lint_on UNUSEDSIGNAL

      assign product = ProductWidth'(shortfall_i[c]) * ProductWidth'(recip_i[c]);
      assign rounds_o[c] = known_i[c] ? known_rounds_i[c]
          : product[ClassRecipShift+:RoundsWidth] + 1'b1;
    end else begin : gen_absent
      // A class that the build leaves out never contends.
      logic unused;

      assign unused = ^{shortfall_i[c], recip_i[c], known_i[c], known_rounds_i[c]};
      assign rounds_o[c] = '0;
    end
    assign position[c] = class_t'(c) - visit_i - 1'b1;
  end

  // FEWEST ROUNDS, FIRST IN ROUND ORDER
  always_comb begin
    for (int c = 0; c < ClassSlots; c++) begin
      winner_o[c] = contender_i[c];
      for (int j = 0; j < ClassSlots; j++) begin
        if (j != c && contender_i[j]) begin
          if (rounds_o[j] < rounds_o[c]
              || (rounds_o[j] == rounds_o[c] && position[j] < position[c])) begin
            winner_o[c] = 1'b0;
          end
        end
      end
    end
  end

endmodule

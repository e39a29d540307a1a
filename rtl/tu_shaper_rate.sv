// Step rate of a shaper rate field, formed by shift and add when the entry is written.
module tu_shaper_rate
  import tu_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                start_i,
    input  shaper_rate_t                        rate_i,
    input  logic         [ShaperScaleWidth-1:0] scale_i,  // floor(2^27 / TICK)
    output logic                                done_o,
    output shaper_step_t                        step_o
);

  localparam int unsigned ProductWidth = ShaperMantissaWidth + ShaperScaleWidth;
  localparam int unsigned BitLengthWidth = $clog2(ProductWidth + 1);
  localparam int unsigned BitWidth = $clog2(ShaperMantissaWidth + 1);
  localparam logic [BitWidth-1:0] LastBit = BitWidth'(ShaperMantissaWidth - 1);

  logic busy_q;
  logic finish_q;
  logic done_q;
  logic [BitWidth-1:0] bit_q;
  shaper_rate_t rate_q;
  logic [ProductWidth-1:0] addend_q;
  logic [ProductWidth-1:0] product_q;
  shaper_step_t step_q;
  logic [BitLengthWidth-1:0] length;
  logic [ShaperStepMantissaWidth-1:0] normalized;

  // NORMALIZE
  // Ms keeps the 16 leading bits of M x S and Es = E + L - 32, with L the bit length.
  always_comb begin
    length = '0;
    for (int b = 0; b < ProductWidth; b++) begin
      if (product_q[b]) length = BitLengthWidth'(b + 1);
    end
    normalized = ShaperStepMantissaWidth'(product_q >> (length - BitLengthWidth'(ShaperStepMantissaWidth)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      finish_q <= 1'b0;
      done_q <= 1'b0;
      bit_q <= '0;
      rate_q <= '0;
      addend_q <= '0;
      product_q <= '0;
      step_q <= '0;
    end else begin
      done_q   <= 1'b0;
      finish_q <= busy_q && bit_q == LastBit;
      if (start_i) begin
        busy_q <= 1'b1;
        bit_q <= '0;
        rate_q <= rate_i;
        addend_q <= ProductWidth'(scale_i);
        product_q <= '0;
      end else if (busy_q) begin
        if (rate_q.mantissa[bit_q]) product_q <= product_q + addend_q;
        addend_q <= addend_q << 1;
        bit_q <= bit_q + 1'b1;
        if (bit_q == LastBit) busy_q <= 1'b0;
      end

      // The result is taken one cycle after the last add.
      if (finish_q) begin
        done_q <= 1'b1;
        if (rate_q.mantissa == '0) begin
          step_q <= '0;
        end else begin
          step_q.mantissa <= normalized;
          step_q.exponent <= ShaperStepExponentWidth'(32'(rate_q.exponent) + 32'(length) - 32);
        end
      end
    end
  end

  assign done_o = done_q;
  assign step_o = step_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q);

  // Accepted rates give exponents from 4 to 25, so none is out of range.
  exponent_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish_q && rate_q.mantissa != '0
      |-> 32'(rate_q.exponent) + 32'(length) >= 32
      && 32'(rate_q.exponent) + 32'(length) - 32 < (1 << ShaperStepExponentWidth));
`endif

endmodule

// Refill of one bucket from its step rate and elapsed steps, in E1 to E3.
module tu_shaper_refill
  import tu_pkg::*;
#(
    localparam int unsigned BucketWidth = 55,
    localparam int unsigned ElapsedWidth = 18,
    localparam int unsigned HalfWidth = ElapsedWidth / 2,
    localparam int unsigned PartialWidth = ShaperStepMantissaWidth + HalfWidth
) (
    input logic clk_i,

    // E1
    input shaper_step_t                       step_i,
    input logic         [ShaperTimeWidth-1:0] now_i,
    input logic         [ShaperTimeWidth-1:0] stamp_i,

    // E2, for the check
    output logic [PartialWidth-1:0] low_o,
    output logic [PartialWidth-1:0] high_o,

    // E4
    output logic signed [BucketWidth-1:0] refill_o
);

  localparam int unsigned ProductWidth = ShaperStepMantissaWidth + ElapsedWidth;
  localparam int unsigned WideWidth = ProductWidth + (1 << ShaperStepExponentWidth);
  localparam int unsigned SaturateBit = 53;  // 2 MB fills any burst from the floor

  typedef logic signed [BucketWidth-1:0] bucket_t;

  localparam bucket_t Saturated = bucket_t'(1) <<< SaturateBit;

  // The refresh sweep keeps the elapsed time below 2^18 steps, so the low bits of the
  // wrapped difference are the whole of it.
  logic [ElapsedWidth-1:0] elapsed;
  logic [PartialWidth-1:0] low_q;
  logic [PartialWidth-1:0] high_q;
  logic [ShaperStepExponentWidth-1:0] exponent_q[2:3];
  logic open_q[2:3];
  logic [ProductWidth-1:0] product_q;
  logic [WideWidth-1:0] wide;
  bucket_t refill_q;

  assign elapsed = ElapsedWidth'(now_i - stamp_i);

  // E1 partial products
  always_ff @(posedge clk_i) begin
    low_q <= PartialWidth'(step_i.mantissa) * PartialWidth'(elapsed[HalfWidth-1:0]);
    high_q <= PartialWidth'(step_i.mantissa) * PartialWidth'(elapsed[ElapsedWidth-1:HalfWidth]);
    exponent_q[2] <= step_i.exponent;
    open_q[2] <= step_i.mantissa == '0;
  end

  // E2 sum
  always_ff @(posedge clk_i) begin
    product_q <= ProductWidth'(low_q) + (ProductWidth'(high_q) << HalfWidth);
    exponent_q[3] <= exponent_q[2];
    open_q[3] <= open_q[2];
  end

  // E3 shift and saturate. An open bucket always refills to its cap.
  assign wide = WideWidth'(product_q) << exponent_q[3];

  always_ff @(posedge clk_i) begin
    if (open_q[3] || wide >= WideWidth'(Saturated)) refill_q <= Saturated;
    else refill_q <= bucket_t'(wide);
  end

  assign low_o = low_q;
  assign high_o = high_q;
  assign refill_o = refill_q;

endmodule

// PIR check of one shaper level, answered from flops in phase 0 of S5.
module tu_shaper_check
  import tu_pkg::*;
#(
    localparam int unsigned BucketWidth = 54,
    localparam int unsigned ByteWidth   = 24
) (
    input logic clk_i,
    input logic rst_ni,

    // E1: the entry as read, and the charge of the decision two ahead
    input logic signed  [     BucketWidth-1:0] pir_i,
    input logic         [ShaperBurstWidth-1:0] pbs_i,
    input shaper_rate_t                        rate_i,
    input logic         [ ShaperTimeWidth-1:0] elapsed_i,
    input logic                                older_valid_i,
    input logic signed  [       ByteWidth-1:0] older_charge_i,

    // E2: the charge of the decision one ahead, once its squash is known
    input logic                                         newer_valid_i,
    input logic signed [  ByteWidth-1:0]                newer_charge_i,
    input logic                                         blocked_i,
    input logic                                         room_i,
    input logic        [MarginSlots-1:0][ByteWidth-1:0] threshold_i,

    // E3
    input  length_t length_i,
    output logic    ok_o,
    output logic    hold_o,
    output margin_t margin_o
);

  localparam int unsigned FractionBits = 32;
  localparam int unsigned TicksBits = 3;  // significant bits of the elapsed ticks
  localparam int unsigned ProductWidth = ShaperMantissaWidth + TicksBits;
  localparam int unsigned ShiftWidth = 6;
  localparam int unsigned WideWidth = ProductWidth + (1 << ShiftWidth);
  localparam int unsigned SaturateBit = 20 + FractionBits;

  typedef logic signed [BucketWidth-1:0] bucket_t;
  typedef logic signed [BucketWidth:0] sum_t;
  typedef logic signed [ByteWidth-1:0] bytes_t;
  typedef logic [ProductWidth-1:0] product_t;

  localparam bucket_t BurstMaxUnits = bucket_t'(1) <<< SaturateBit;

  // The check takes the PIR bucket as last written, adds a refill that is never
  // above the exact refill since that write, caps it at the burst, and takes off
  // the charges of the two older decisions whose writes it did not see. Each step
  // can only make the answer lower than the exact bucket, so a decision can be
  // refused for a positive bucket but never sent on a spent one. The margins leave
  // the refill out.
  bytes_t base_q;
  bucket_t value_q;
  bucket_t burst_q;
  product_t product_q;
  logic [ShiftWidth-1:0] shift_q;
  logic burst_positive_q;
  logic ok_q;
  logic hold_q;
  logic [MarginSlots-1:0][ByteWidth-1:0] level_q;
  bucket_t burst;
  bucket_t older_units;
  sum_t newer_units;
  logic [TicksBits-1:0] ticks;
  logic [ShiftWidth-1:0] scale;
  product_t multiple[1 << TicksBits];
  logic [WideWidth-1:0] wide;
  bucket_t refill;
  sum_t sum;
  bytes_t level;
  logic over;
  logic positive;

  assign burst = bucket_t'(pbs_i) <<< FractionBits;
  assign older_units = older_valid_i ? bucket_t'(older_charge_i) <<< FractionBits : '0;
  assign newer_units = sum_t'(newer_charge_i) <<< FractionBits;
  assign level = base_q - (newer_valid_i ? newer_charge_i : '0);

  // E1 rounding of the elapsed ticks
  // The elapsed ticks are rounded down to their three leading bits (exact up to
  // seven), so the refill is a small product here and a shift in E2.
  always_comb begin
    ticks = elapsed_i[TicksBits-1:0];
    scale = '0;
    for (int b = TicksBits; b < ShaperTimeWidth; b++) begin
      if (elapsed_i[b]) begin
        ticks = elapsed_i[b-:TicksBits];
        scale = ShiftWidth'(b - TicksBits + 1);
      end
    end

    for (int t = 0; t < (1 << TicksBits); t++) begin
      multiple[t] = product_t'(rate_i.mantissa) * product_t'(t);
    end
  end

  // E2 refill and sums
  // A refill of 1 MB or more fills any burst, and saturating it there keeps the
  // sum inside one extra bit.
  always_comb begin
    wide = WideWidth'(product_q) << shift_q;
    refill = (wide[WideWidth-1:SaturateBit] != '0) ? BurstMaxUnits : bucket_t'(wide);
    sum = sum_t'(value_q) + sum_t'(refill);
    over = sum > sum_t'(burst_q);
    if (over) begin
      positive = newer_valid_i ? sum_t'(burst_q) > newer_units : burst_positive_q;
    end else begin
      positive = newer_valid_i ? sum > newer_units : sum > 0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      value_q <= '0;
      burst_q <= '0;
      product_q <= '0;
      shift_q <= '0;
      burst_positive_q <= 1'b0;
      ok_q <= 1'b0;
      hold_q <= 1'b0;
      level_q <= '0;
    end else begin
      // E1, whole bytes strictly below the bucket for the margins
      base_q <= bytes_t'((pir_i - bucket_t'(1)) >>> FractionBits)
          - (older_valid_i ? older_charge_i : '0);
      value_q <= pir_i - older_units;
      burst_q <= burst - older_units;
      burst_positive_q <= burst > older_units;
      product_q <= multiple[ticks];
      shift_q <= ShiftWidth'(rate_i.exponent) + ShiftWidth'(ShaperRateShift) + scale;

      // E2. A decision through a held node is refused at port level instead, so the
      // node scheduler does not put the node on the wheel and it writes nothing.
      ok_q <= (positive && room_i) || blocked_i;
      hold_q <= blocked_i;
      for (int m = 0; m < MarginSlots; m++) begin
        level_q[m] <= ByteWidth'(level - bytes_t'(threshold_i[m]));
      end
    end
  end

  // E3
  assign ok_o   = ok_q;
  assign hold_o = hold_q;

  always_comb begin
    margin_o = '0;
    for (int m = 0; m < MarginSlots; m++) begin
      if (bytes_t'(level_q[m]) >= bytes_t'({1'b0, length_i})) margin_o = margin_t'(m);
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  held_check_answers_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_o |-> ok_o);

  logic [WideWidth-1:0] exact_q;

  always_ff @(posedge clk_i) begin
    exact_q <= (WideWidth'(rate_i.mantissa) * WideWidth'(elapsed_i))
        << (ShiftWidth'(rate_i.exponent) + ShiftWidth'(ShaperRateShift));
  end

  refill_below_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) WideWidth'(refill) <= exact_q);
`endif

endmodule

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
  localparam int unsigned CheckTicks = 2;

  typedef logic signed [BucketWidth-1:0] bucket_t;
  typedef logic signed [ByteWidth-1:0] bytes_t;

  // The check takes the PIR bucket as last written, adds the refill of up to two
  // ticks since that write, caps it at the burst, and takes off the charges of
  // the two older decisions whose writes it did not see. Each step can only make
  // the answer lower than the exact bucket, so a decision can be refused for a
  // positive bucket but never sent on a spent one. The margins leave the refill out.
  bytes_t base_q;
  bucket_t value_q;
  bucket_t burst_q;
  bucket_t step_q;
  logic [1:0] ticks_q;
  logic burst_positive_q;
  logic ok_q;
  logic hold_q;
  logic [MarginSlots-1:0][ByteWidth-1:0] level_q;
  bucket_t burst;
  bucket_t older_units;
  bucket_t newer_units;
  bucket_t refill;
  bytes_t level;
  logic over;
  logic positive;

  assign burst = bucket_t'(pbs_i) <<< FractionBits;
  assign older_units = older_valid_i ? bucket_t'(older_charge_i) <<< FractionBits : '0;
  assign newer_units = bucket_t'(newer_charge_i) <<< FractionBits;
  assign level = base_q - (newer_valid_i ? newer_charge_i : '0);

  always_comb begin
    unique case (ticks_q)
      2'd0: refill = '0;
      2'd1: refill = step_q;
      default: refill = step_q <<< 1;
    endcase
    over = value_q + refill > burst_q;
    if (over) begin
      positive = newer_valid_i ? burst_q > newer_units : burst_positive_q;
    end else begin
      positive = newer_valid_i ? value_q + refill > newer_units : value_q + refill > 0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      value_q <= '0;
      burst_q <= '0;
      step_q <= '0;
      ticks_q <= '0;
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
      step_q <= bucket_t'(rate_i.mantissa) <<< (6'(rate_i.exponent) + 6'(ShaperRateShift));
      ticks_q <= (elapsed_i > ShaperTimeWidth'(CheckTicks)) ? 2'(CheckTicks) : 2'(elapsed_i);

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
`endif

endmodule

// Exact PIR check of one shaper level, answered from flops in phase 0 of S5.
module tu_shaper_check
  import tu_pkg::*;
#(
    localparam int unsigned BucketWidth = 55,
    localparam int unsigned ByteWidth = 24,
    localparam int unsigned PartialWidth = 25
) (
    input logic clk_i,
    input logic rst_ni,

    // E1: the entry as read, and the decision one ahead, which is checked now
    input logic signed  [     BucketWidth-1:0] pir_i,
    input logic         [ShaperBurstWidth-1:0] pbs_i,
    input shaper_step_t                        step_i,
    input logic         [ ShaperTimeWidth-1:0] now_i,
    input logic                                older_write_i,  // decision two ahead wrote the node
    input logic                                newer_same_i,   // decision one ahead is on the node
    input logic         [ ShaperTimeWidth-1:0] newer_now_i,
    input logic signed  [       ByteWidth-1:0] newer_charge_i,

    // E2
    input logic signed [    BucketWidth-1:0] history_pir_i,    // write of the decision two ahead
    input logic        [ShaperTimeWidth-1:0] history_stamp_i,
    input logic        [   PartialWidth-1:0] low_i,
    input logic        [   PartialWidth-1:0] high_i,
    input logic                              newer_passed_i,   // decision one ahead committed
    input logic                              blocked_i,

    // E3
    output logic ok_o,
    output logic hold_o
);

  localparam int unsigned FractionBits = 32;
  localparam int unsigned HalfWidth = 9;
  localparam int unsigned SumWidth = BucketWidth + 2;

  typedef logic signed [BucketWidth-1:0] bucket_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  localparam bucket_t Floor = -(bucket_t'(1) <<< (20 + FractionBits));

  // The check never adds the refill. For a product P of the step mantissa and the
  // elapsed steps, P x 2^Es > X holds exactly when P > floor(X / 2^Es), so E1 shifts
  // the thresholds instead and E2 compares the unshifted product with them.
  bucket_t base;
  bucket_t charge_units;
  bucket_t step_units;
  bucket_t newer_step;
  bucket_t burst_units;

  bucket_t alone_q;  // floor(-base / 2^Es)
  bucket_t behind_q;  // floor((charge - base) / 2^Es)
  logic burst_ok_q;  // burst + step - charge > 0
  bucket_t step_q;
  bucket_t step_less_charge_q;
  bucket_t less_charge_q;
  logic [ShaperTimeWidth-1:0] now_q;
  logic older_write_q;
  logic newer_same_q;
  logic open_q;
  logic ok_q;
  logic hold_q;

  assign base = (pir_i < Floor) ? Floor : pir_i;
  assign charge_units = bucket_t'(newer_charge_i) <<< FractionBits;
  assign step_units = bucket_t'(step_i.mantissa) <<< step_i.exponent;
  assign newer_step = (newer_now_i != now_i) ? step_units : '0;
  assign burst_units = bucket_t'(pbs_i) <<< FractionBits;

  // E2
  sum_t product;
  sum_t history_value;
  logic alone_ok;
  logic behind_ok;

  always_comb begin
    product = sum_t'(low_i) + (sum_t'(high_i) <<< HalfWidth);
    if (older_write_q) begin
      history_value = sum_t'(history_pir_i);
      alone_ok = history_value + ((history_stamp_i != now_q) ? sum_t'(step_q) : sum_t'(0)) > 0;
      behind_ok = history_value + ((history_stamp_i != now_q) ? sum_t'(step_less_charge_q)
                                                              : sum_t'(less_charge_q)) > 0;
    end else begin
      history_value = '0;
      alone_ok = product > sum_t'(alone_q);
      behind_ok = product > sum_t'(behind_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alone_q <= '0;
      behind_q <= '0;
      burst_ok_q <= 1'b0;
      step_q <= '0;
      step_less_charge_q <= '0;
      less_charge_q <= '0;
      now_q <= '0;
      older_write_q <= 1'b0;
      newer_same_q <= 1'b0;
      open_q <= 1'b0;
      ok_q <= 1'b0;
      hold_q <= 1'b0;
    end else begin
      // E1
      alone_q <= (-base) >>> step_i.exponent;
      behind_q <= (charge_units - base) >>> step_i.exponent;
      burst_ok_q <= burst_units + newer_step - charge_units > 0;
      step_q <= step_units;
      step_less_charge_q <= step_units - charge_units;
      less_charge_q <= -charge_units;
      now_q <= now_i;
      older_write_q <= older_write_i;
      newer_same_q <= newer_same_i;
      open_q <= step_i.mantissa == '0;

      // E2. A decision through a held node is refused at port level instead, so the
      // node scheduler does not put the node on the wheel and it writes nothing.
      ok_q <= blocked_i || open_q ||
          ((newer_same_q && newer_passed_i) ? behind_ok && burst_ok_q : alone_ok);
      hold_q <= blocked_i;
    end
  end

  // E3
  assign ok_o   = ok_q;
  assign hold_o = hold_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  held_check_answers_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_o |-> ok_o);
`endif

endmodule

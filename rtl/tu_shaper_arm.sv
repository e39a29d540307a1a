// Wait computation that places a shaper wheel record at the tick its bucket turns positive.
module tu_shaper_arm
  import tu_pkg::*;
#(
    parameter  int unsigned RecordWidth = 13,
    localparam int unsigned BucketWidth = 54
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                  arm_valid_i,
    input logic        [        RecordWidth-1:0] arm_record_i,
    input logic        [    ShaperTimeWidth-1:0] arm_stamp_i,
    input logic                                  arm_retry_i,     // dropped visit, next tick
    input logic                                  arm_now_i,       // positive node, at once
    input logic        [ShaperExponentWidth-1:0] arm_exponent_i,
    input logic        [   ShaperRecipWidth-1:0] arm_recip_i,
    input logic signed [        BucketWidth-1:0] arm_shortfall_i,

    output logic                       push_valid_o,
    output logic [    RecordWidth-1:0] push_record_o,
    output logic [ShaperTimeWidth-1:0] push_due_o
);

  localparam int unsigned WheelSlots = 256;
  localparam int unsigned FarShortfallWidth = 20;
  localparam int unsigned ProductWidth = FarShortfallWidth + ShaperRecipWidth;
  localparam int unsigned RecipShift = 24;

  typedef logic signed [BucketWidth-1:0] bucket_t;
  typedef logic [ShaperTimeWidth-1:0] stamp_t;

  logic valid_q[1:3];
  logic [RecordWidth-1:0] record_q[1:3];
  stamp_t stamp_q[1:3];
  logic retry_q[1:3];
  logic now_q[1:3];
  logic [ShaperExponentWidth-1:0] exponent_q;
  logic [ShaperRecipWidth-1:0] recip_q[1:2];
  bucket_t shortfall_q;
  logic far_q[2:3];
  logic [FarShortfallWidth-1:0] scaled_q;
  logic [ProductWidth-1:0] product_q;
  bucket_t scaled;
  stamp_t wait_ticks;

  // A1 scales the shortfall by the exponent, A2 multiplies by the reciprocal of the
  // mantissa, and A3 pushes the record. The estimate never exceeds the exact wait,
  // so a record can come up early and is then armed again, but never late.
  assign scaled = shortfall_q >>> (6'(exponent_q) + 6'(ShaperRateShift));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 1; k <= 3; k++) begin
        valid_q[k] <= 1'b0;
        record_q[k] <= '0;
        stamp_q[k] <= '0;
        retry_q[k] <= 1'b0;
        now_q[k] <= 1'b0;
      end
      exponent_q <= '0;
      recip_q[1] <= '0;
      recip_q[2] <= '0;
      shortfall_q <= '0;
      far_q[2] <= 1'b0;
      far_q[3] <= 1'b0;
      scaled_q <= '0;
      product_q <= '0;
    end else begin
      valid_q[1] <= arm_valid_i;
      record_q[1] <= arm_record_i;
      stamp_q[1] <= arm_stamp_i;
      retry_q[1] <= arm_retry_i;
      now_q[1] <= arm_now_i;
      exponent_q <= arm_exponent_i;
      recip_q[1] <= arm_recip_i;
      shortfall_q <= arm_shortfall_i;
      for (int k = 2; k <= 3; k++) begin
        valid_q[k] <= valid_q[k-1];
        record_q[k] <= record_q[k-1];
        stamp_q[k] <= stamp_q[k-1];
        retry_q[k] <= retry_q[k-1];
        now_q[k] <= now_q[k-1];
      end
      recip_q[2] <= recip_q[1];
      far_q[2]   <= scaled >= (bucket_t'(1) <<< FarShortfallWidth);
      scaled_q   <= FarShortfallWidth'(scaled);
      far_q[3]   <= far_q[2];
      product_q  <= scaled_q * recip_q[2];
    end
  end

  // A wait past the horizon is cut to one revolution and looked at again then.
  always_comb begin
    if (now_q[3]) begin
      wait_ticks = '0;
    end else if (retry_q[3]) begin
      wait_ticks = 1;
    end else if (far_q[3] || (product_q >> RecipShift) >= ProductWidth'(WheelSlots - 2)) begin
      wait_ticks = stamp_t'(WheelSlots - 1);
    end else begin
      wait_ticks = stamp_t'(product_q >> RecipShift) + 1'b1;
    end
  end

  assign push_valid_o  = valid_q[3];
  assign push_record_o = record_q[3];
  assign push_due_o    = stamp_q[3] + wait_ticks;

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  shortfall_not_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arm_valid_i |-> arm_shortfall_i >= 0);

  one_kind_of_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arm_valid_i |-> !(arm_retry_i && arm_now_i));
`endif

endmodule

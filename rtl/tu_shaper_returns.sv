// Returns of one shaper level: the wait of each record, the short-wait list and the wheel.
module tu_shaper_returns
  import tu_pkg::*;
#(
    parameter int unsigned Entries = 4096,
    parameter int unsigned WheelSlots = 4096,
    parameter int unsigned ShortEntries = 32,
    localparam int unsigned NodeWidth = width_of(Entries),
    localparam int unsigned RecordWidth = NodeWidth + 1,  // {waits for CIR, node}
    localparam int unsigned BucketWidth = 55
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [ShaperTimeWidth-1:0] now_i,  // op time of a service op issued now

    // record armed by an E5 write
    input logic                                    arm_valid_i,
    input logic         [         RecordWidth-1:0] arm_record_i,
    input logic         [     ShaperTimeWidth-1:0] arm_stamp_i,
    input logic                                    arm_now_i,
    input shaper_step_t                            arm_step_i,
    input logic         [ShaperStepRecipWidth-1:0] arm_recip_i,
    input logic signed  [         BucketWidth-1:0] arm_shortfall_i,

    // records of a node rewritten by a table command
    input logic                       expire_pir_i,
    input logic                       expire_cir_i,
    input logic [      NodeWidth-1:0] expire_node_i,
    input logic [ShaperTimeWidth-1:0] expire_due_i,

    // ready record for a service op
    output logic                   pop_valid_o,
    output logic [RecordWidth-1:0] pop_record_o,
    input  logic                   pop_i,
    input  logic                   stall_i,

    output logic busy_o,  // the wheel still handles an expiry
    output logic expiry_ready_o  // the wheel can take an expiry now
);

  localparam int unsigned ShortSteps = 8;  // a record due sooner goes to the short-wait list

  typedef logic [ShaperTimeWidth-1:0] stamp_t;
  typedef logic [RecordWidth-1:0] record_t;

  logic push_valid;
  record_t push_record;
  stamp_t push_due;
  logic push_short;
  logic short_room;
  logic move_valid;
  record_t move_record;
  stamp_t move_due;
  logic arm_holds_pir;
  logic arm_holds_cir;
  logic short_holds_pir;
  logic short_holds_cir;
  logic wheel_expire_pir;
  logic wheel_expire_cir;

  tu_shaper_arm #(
      .RecordWidth(RecordWidth)
  ) u_arm (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .arm_valid_i    (arm_valid_i),
      .arm_record_i   (arm_record_i),
      .arm_stamp_i    (arm_stamp_i),
      .arm_now_i      (arm_now_i),
      .arm_step_i     (arm_step_i),
      .arm_recip_i    (arm_recip_i),
      .arm_shortfall_i(arm_shortfall_i),
      .expire_pir_i   (expire_pir_i),
      .expire_cir_i   (expire_cir_i),
      .expire_node_i  (expire_node_i),
      .holds_pir_o    (arm_holds_pir),
      .holds_cir_o    (arm_holds_cir),
      .push_valid_o   (push_valid),
      .push_record_o  (push_record),
      .push_due_o     (push_due)
  );

  // The arm takes the list first, and the wheel moves a record in when the list has
  // room and the arm does not push.
  always_comb begin
    push_short = push_valid && short_room &&
        $signed(push_due - now_i) < $signed(stamp_t'(ShortSteps));
  end

  tu_shaper_short #(
      .RecordWidth(RecordWidth),
      .Entries(ShortEntries)
  ) u_short (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .now_i        (now_i),
      .push_valid_i (push_short || (move_valid && short_room)),
      .push_record_i(push_short ? push_record : move_record),
      .push_due_i   (push_short ? push_due : move_due),
      .room_o       (short_room),
      .expire_pir_i (expire_pir_i),
      .expire_cir_i (expire_cir_i),
      .expire_node_i(expire_node_i),
      .expire_due_i (expire_due_i),
      .holds_pir_o  (short_holds_pir),
      .holds_cir_o  (short_holds_cir),
      .pop_valid_o  (pop_valid_o),
      .pop_record_o (pop_record_o),
      .pop_i        (pop_i),
      .stall_i      (stall_i)
  );

  // A linked record that the arm or the list holds is not on the wheel, whose word of
  // it is then stale or was never written since reset, so the wheel gets no expiry
  // for it.
  assign wheel_expire_pir = expire_pir_i && !arm_holds_pir && !short_holds_pir;
  assign wheel_expire_cir = expire_cir_i && !arm_holds_cir && !short_holds_cir;

  tu_shaper_wheel #(
      .Entries(Entries),
      .WheelSlots(WheelSlots)
  ) u_wheel (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .now_i         (now_i),
      .push_valid_i  (push_valid && !push_short),
      .push_record_i (push_record),
      .push_due_i    (push_due),
      .expire_valid_i(wheel_expire_pir || wheel_expire_cir),
      .expire_node_i (expire_node_i),
      .expire_pir_i  (wheel_expire_pir),
      .expire_cir_i  (wheel_expire_cir),
      .expire_due_i  (expire_due_i),
      .move_valid_o  (move_valid),
      .move_record_o (move_record),
      .move_due_o    (move_due),
      .move_ready_i  (!push_short && short_room),
      .busy_o        (busy_o),
      .expiry_ready_o(expiry_ready_o)
  );

endmodule

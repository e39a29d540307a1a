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

  typedef struct packed {
    logic    valid;
    record_t record;
    stamp_t  due;
  } back_t;

  logic push_valid;
  record_t push_record;
  stamp_t push_due;
  logic push_short;
  logic arm_taken;
  logic move_valid;
  record_t move_record;
  stamp_t move_due;
  logic move_taken;
  logic arm_holds_pir;
  logic arm_holds_cir;
  logic short_holds_pir;
  logic short_holds_cir;
  logic back_holds_pir;
  logic back_holds_cir;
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

  assign push_short = push_valid && $signed(push_due - now_i) < $signed(stamp_t'(ShortSteps));

  // GIVE-BACK REGISTER
  // A record that the list gives up, or a move that finds no place in it, goes back to
  // the wheel through the arm's push port in a cycle in which the arm sends nothing to
  // the wheel.
  back_t back_q;
  logic arm_to_wheel;
  logic back_send;
  logic back_load;
  record_t back_record;
  stamp_t back_due;
  logic back_match;

  assign arm_to_wheel = push_valid && !(push_short && arm_taken);
  assign back_send = back_q.valid && !arm_to_wheel;
  assign back_match = back_q.valid && ((expire_pir_i && back_q.record == {1'b0, expire_node_i})
      || (expire_cir_i && back_q.record == {1'b1, expire_node_i}));
  assign back_holds_pir = back_match && !back_q.record[RecordWidth-1];
  assign back_holds_cir = back_match && back_q.record[RecordWidth-1];

  tu_shaper_short #(
      .RecordWidth(RecordWidth),
      .Entries(ShortEntries)
  ) u_short (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .now_i        (now_i),
      .arm_valid_i  (push_short),
      .arm_record_i (push_record),
      .arm_due_i    (push_due),
      .arm_taken_o  (arm_taken),
      .move_valid_i (move_valid),
      .move_record_i(move_record),
      .move_due_i   (move_due),
      .move_taken_o (move_taken),
      .back_empty_i (!back_q.valid),
      .back_ready_i (!back_q.valid || back_send),
      .back_valid_o (back_load),
      .back_record_o(back_record),
      .back_due_o   (back_due),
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_q <= '0;
    end else if (back_load) begin
      back_q <= '{valid: 1'b1, record: back_record, due: back_due};
    end else if (back_send) begin
      back_q.valid <= 1'b0;
    end else if (back_match) begin
      back_q.due <= expire_due_i;
    end
  end

  // A linked record that the arm, the list or the give-back register holds is not on
  // the wheel, whose word of it is then stale or was never written since reset, so
  // the wheel gets no expiry for it.
  assign wheel_expire_pir = expire_pir_i && !arm_holds_pir && !short_holds_pir && !back_holds_pir;
  assign wheel_expire_cir = expire_cir_i && !arm_holds_cir && !short_holds_cir && !back_holds_cir;

  tu_shaper_wheel #(
      .Entries(Entries),
      .WheelSlots(WheelSlots)
  ) u_wheel (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .now_i         (now_i),
      .push_valid_i  (arm_to_wheel || back_send),
      .push_record_i (arm_to_wheel ? push_record : back_q.record),
      .push_due_i    (arm_to_wheel ? push_due : back_match ? expire_due_i : back_q.due),
      .expire_valid_i(wheel_expire_pir || wheel_expire_cir),
      .expire_node_i (expire_node_i),
      .expire_pir_i  (wheel_expire_pir),
      .expire_cir_i  (wheel_expire_cir),
      .expire_due_i  (expire_due_i),
      .move_valid_o  (move_valid),
      .move_record_o (move_record),
      .move_due_o    (move_due),
      .move_ready_i  (move_taken),
      .busy_o        (busy_o),
      .expiry_ready_o(expiry_ready_o)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  give_back_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) back_load |-> !back_q.valid || back_send);
`endif

endmodule

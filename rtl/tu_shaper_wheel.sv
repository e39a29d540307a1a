// Timer wheel of one shaper level, with one linked list of wheel records per tick.
module tu_shaper_wheel
  import tu_pkg::*;
#(
    parameter int unsigned Entries = 4096,
    localparam int unsigned NodeWidth = width_of(Entries),
    localparam int unsigned RecordWidth = NodeWidth + 1  // {waits for CIR, node}
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [ShaperTimeWidth-1:0] now_i,

    input logic                       push_valid_i,
    input logic [    RecordWidth-1:0] push_record_i,
    input logic [ShaperTimeWidth-1:0] push_due_i,

    output logic                   pop_valid_o,
    output logic [RecordWidth-1:0] pop_record_o,
    input  logic                   pop_ready_i
);

  localparam int unsigned Slots = 256;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned Records = 2 * Entries;

  typedef logic [ShaperTimeWidth-1:0] stamp_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [RecordWidth-1:0] record_t;

  typedef struct packed {
    logic    valid;
    record_t record;
  } next_t;

  // SLOT HEADS
  // Head records are data qualified by head_valid_q and need no reset.
  logic [Slots-1:0] head_valid_q;
  record_t head_q[Slots];

  // SCANNER
  // The scanner takes a whole slot list at once (detach) and then walks it,
  // so a push never races a pop on the same list.
  slot_t slot_q;
  stamp_t scan_q;
  logic fresh_q;  // slot not yet detached since the scanner arrived
  logic drain_valid_q;
  record_t drain_q;
  logic next_pending_q;

  logic detach;
  logic advance;
  logic pop;
  logic behind;
  slot_t push_slot;
  next_t next_write;
  next_t next_read;

  assign behind = $signed(push_due_i - scan_q) <= 0;
  assign push_slot = behind ? slot_q : slot_t'(push_due_i);
  assign detach = fresh_q && !drain_valid_q && !next_pending_q;
  assign advance = !fresh_q && !drain_valid_q && !next_pending_q && scan_q != now_i;
  assign pop = pop_valid_o && pop_ready_i;

  // A record pushed into the slot being detached starts the slot's new list.
  always_comb begin
    next_write.valid  = head_valid_q[push_slot] && !(detach && push_slot == slot_q);
    next_write.record = head_q[push_slot];
  end

  always_ff @(posedge clk_i) begin
    if (push_valid_i) begin
      head_q[push_slot] <= push_record_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= '0;
      slot_q <= '0;
      scan_q <= '0;
      fresh_q <= 1'b1;
      drain_valid_q <= 1'b0;
      drain_q <= '0;
      next_pending_q <= 1'b0;
    end else begin
      if (detach) begin
        fresh_q <= 1'b0;
        if (head_valid_q[slot_q]) begin
          drain_valid_q <= 1'b1;
          drain_q <= head_q[slot_q];
          head_valid_q[slot_q] <= 1'b0;
        end
      end

      if (advance) begin
        slot_q  <= slot_q + 1'b1;
        scan_q  <= scan_q + 1'b1;
        fresh_q <= 1'b1;
      end

      if (pop) begin
        drain_valid_q  <= 1'b0;
        next_pending_q <= 1'b1;
      end
      if (next_pending_q) begin
        next_pending_q <= 1'b0;
        drain_valid_q <= next_read.valid;
        drain_q <= next_read.record;
      end

      // A push behind the scanner goes into the current slot, which is then taken again.
      if (push_valid_i) begin
        head_valid_q[push_slot] <= 1'b1;
        if (behind) begin
          fresh_q <= 1'b1;
        end
      end
    end
  end

  assign pop_valid_o  = drain_valid_q && !next_pending_q;
  assign pop_record_o = drain_q;

  // NEXT RECORDS
  tu_ram_1r1w #(
      .Depth(Records),
      .Width($bits(next_t))
  ) u_next (
      .clk_i  (clk_i),
      .re_i   (pop),
      .raddr_i(drain_q),
      .rdata_o(next_read),
      .we_i   (push_valid_i),
      .waddr_i(push_record_i),
      .wdata_i(next_write),
      .wmask_i('1)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  // Records on the wheel, as a model for the checks below.
  logic [Records-1:0] linked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      linked_q <= '0;
    end else begin
      if (pop) linked_q[drain_q] <= 1'b0;
      if (push_valid_i) linked_q[push_record_i] <= 1'b1;
    end
  end

  one_record_per_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_i |-> !linked_q[push_record_i] || (pop && drain_q == push_record_i));

  popped_record_was_pushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> linked_q[drain_q]);

  // A record is examined no later than its due tick plus the scanner's lag, and the
  // lag stays under one tick per record of the level.
  scanner_lag_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $signed(
      now_i - scan_q
  ) >= 0 && now_i - scan_q <= stamp_t'(Records));

`endif

endmodule

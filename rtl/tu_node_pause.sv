// Per-port pause lists of parked subscribers and their drain after a release.
module tu_node_pause
  import tu_pkg::*;
#(
    parameter int unsigned NumSubscribers = 4096,
    parameter int unsigned NumPorts = 16,
    localparam int unsigned ChildWidth = (NumSubscribers > 1) ? $clog2(NumSubscribers) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic phase_i,
    input logic init_done_i,

    input logic [MaxPorts-1:0][ClassSlots-1:0] pause_i,

    // INITIALIZATION
    input logic                  init_valid_i,
    input logic [ChildWidth-1:0] init_child_i,

    // PARK AT APPLY
    input logic                         park_read_i,    // phase 0
    input logic                         park_valid_i,   // phase 1
    input logic        [ChildWidth-1:0] park_child_i,
    input port_t                        park_port_i,
    input logic                         park_strict_i,
    input class_mask_t                  park_classes_i,

    // STATE OF THE INSERTION CHILD
    input  logic                  query_read_i,        // phase 1
    input  logic [ChildWidth-1:0] query_read_child_i,
    input  logic [ChildWidth-1:0] query_child_i,       // next phase 0
    output logic [           1:0] query_parked_o,      // strict, bulk
    output logic [  MaxPorts-1:0] port_parked_o,       // pause list not empty
    output logic                  query_listed_o,

    // ACTIVATION OF A PAUSED CLASS (phase 0)
    input logic                    unpark_valid_i,
    input logic   [ChildWidth-1:0] activate_child_i,
    input logic   [           1:0] unpark_tiers_i,
    input logic                    add_class_valid_i,
    input class_t                  add_class_i,

    // DRAIN
    output logic                         drain_valid_o,
    output port_t                        drain_port_o,
    output logic        [ChildWidth-1:0] drain_child_o,
    input  logic                         drain_take_i,        // phase 1
    output class_mask_t                  drain_classes_o,     // next phase 0
    output port_t                        drain_taken_port_o,
    input  logic                         drain_commit_i,      // phase 0
    input  logic        [           1:0] drain_parked_i       // tiers still parked after it
);

  typedef logic [ChildWidth-1:0] child_t;

  // Pause state of a subscriber: parked tiers (strict, bulk) and pause-list membership.
  localparam int unsigned ListedBit = 2;
  localparam int unsigned StateWidth = 3;

  typedef logic [StateWidth-1:0] state_t;

  // STATE
  logic                                       nonempty_q    [NumPorts];
  child_t                                     head_q        [NumPorts];
  child_t                                     tail_q        [NumPorts];
  logic                                       drain_q       [NumPorts];
  child_t                                     last_q        [NumPorts];
  logic        [MaxPorts-1:0][ClassSlots-1:0] pause_q;
  logic                                       taken_q;
  port_t                                      taken_port_q;
  child_t                                     taken_child_q;

  // RAMS
  child_t                                     next_rdata;
  class_mask_t                                mask_rdata;
  logic                                       link_we;
  child_t                                     link_waddr;
  child_t                                     link_wdata;
  logic                                       mask_we;
  child_t                                     mask_waddr;
  class_mask_t                                mask_wdata;
  class_mask_t                                mask_wmask;
  state_t                                     state_rdata;
  logic        [         1:0]                 parked_rdata;
  logic                                       park_listed;
  logic                                       state_we;
  child_t                                     state_waddr;
  state_t                                     state_wdata;
  state_t                                     state_wmask;

  // Every bit is set and cleared alone, so no write needs a read. The insertion child is
  // read in phase 1 for the next phase 0, and the apply child in phase 0 for the park.
  tu_node_ram #(
      .Depth(NumSubscribers),
      .Width(StateWidth)
  ) u_state_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (phase_i ? query_read_i : park_read_i),
      .raddr_i(phase_i ? query_read_child_i : park_child_i),
      .rdata_o(state_rdata),
      .we_i   (state_we),
      .waddr_i(state_waddr),
      .wdata_i(state_wdata),
      .wmask_i(state_wmask)
  );

  assign parked_rdata = state_rdata[1:0];
  assign park_listed = state_rdata[ListedBit];
  assign query_parked_o = parked_rdata;
  assign query_listed_o = state_rdata[ListedBit];

  always_comb begin
    port_parked_o = '0;
    for (int p = 0; p < NumPorts; p++) port_parked_o[p] = nonempty_q[p];
  end

  tu_node_ram #(
      .Depth(NumSubscribers),
      .Width(ChildWidth)
  ) u_link_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (drain_take_i),
      .raddr_i(drain_child_o),
      .rdata_o(next_rdata),
      .we_i   (link_we),
      .waddr_i(link_waddr),
      .wdata_i(link_wdata),
      .wmask_i('1)
  );

  tu_node_ram #(
      .Depth(NumSubscribers),
      .Width(ClassSlots)
  ) u_mask_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (drain_take_i),
      .raddr_i(drain_child_o),
      .rdata_o(mask_rdata),
      .we_i   (mask_we),
      .waddr_i(mask_waddr),
      .wdata_i(mask_wdata),
      .wmask_i(mask_wmask)
  );

  assign drain_classes_o = mask_rdata;
  assign drain_taken_port_o = taken_port_q;

  // DRAIN CHOICE
  // The lowest port with a drain under way goes first; a drain ends after one pass.
  always_comb begin
    drain_valid_o = 1'b0;
    drain_port_o  = '0;
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (drain_q[p] && nonempty_q[p]) begin
        drain_valid_o = 1'b1;
        drain_port_o  = port_t'(p);
      end
    end
  end

  assign drain_child_o = head_q[drain_port_o];

  // DRAIN COMMIT
  logic requeue;

  assign requeue = drain_commit_i && |drain_parked_i;

  // RAM WRITES
  // Drain requeues write in phase 0 and parks in phase 1, so one link write per cycle.
  always_comb begin
    link_we = 1'b0;
    link_waddr = '0;
    link_wdata = '0;
    mask_we = 1'b0;
    mask_waddr = '0;
    mask_wdata = '0;
    mask_wmask = '0;
    state_we = 1'b0;
    state_waddr = taken_child_q;
    state_wdata = '0;
    state_wmask = '0;
    if (init_valid_i) begin
      mask_we = 1'b1;
      mask_waddr = init_child_i;
      mask_wmask = '1;
      state_we = 1'b1;
      state_waddr = init_child_i;
      state_wmask = '1;
    end else if (!phase_i) begin
      if (unpark_valid_i) begin
        state_we = 1'b1;
        state_waddr = activate_child_i;
        state_wmask[1:0] = unpark_tiers_i;
      end else begin
        state_we = drain_commit_i;
        state_wdata = {|drain_parked_i, drain_parked_i};
        state_wmask = '1;
      end
      link_we = requeue;
      link_waddr = tail_q[taken_port_q];
      link_wdata = taken_child_q;
      // A drain drops the released classes, so a class served and emptied since does not
      // link its subscriber again at a later drain.
      if (drain_commit_i) begin
        mask_we = 1'b1;
        mask_waddr = taken_child_q;
        mask_wmask = mask_rdata & ~pause_i[taken_port_q];
      end else begin
        mask_we = add_class_valid_i;
        mask_waddr = activate_child_i;
        mask_wdata = '1;
        mask_wmask = class_mask_t'(1) << add_class_i;
      end
    end else begin
      link_we = park_valid_i && !park_listed && nonempty_q[park_port_i];
      link_waddr = tail_q[park_port_i];
      link_wdata = park_child_i;
      mask_we = park_valid_i;
      mask_waddr = park_child_i;
      mask_wdata = '1;
      mask_wmask = park_classes_i;
      state_we = park_valid_i;
      state_waddr = park_child_i;
      state_wdata = '1;
      state_wmask = {1'b1, !park_strict_i, park_strict_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumPorts; p++) begin
        nonempty_q[p] <= 1'b0;
        head_q[p] <= '0;
        tail_q[p] <= '0;
        drain_q[p] <= 1'b0;
        last_q[p] <= '0;
      end
      pause_q <= '0;
      taken_q <= 1'b0;
      taken_port_q <= '0;
      taken_child_q <= '0;
    end else begin
      pause_q <= pause_i;

      if (phase_i) begin
        taken_q <= drain_take_i;
        if (drain_take_i) begin
          taken_port_q  <= drain_port_o;
          taken_child_q <= drain_child_o;
        end
      end

      // Drain step in phase 0
      if (!phase_i && drain_commit_i) begin
        if (taken_child_q == last_q[taken_port_q]) begin
          drain_q[taken_port_q] <= 1'b0;
        end
        // Pop the head, then put it back at the tail while it is still parked.
        if (head_q[taken_port_q] == tail_q[taken_port_q]) begin
          nonempty_q[taken_port_q] <= requeue;
        end else begin
          head_q[taken_port_q] <= next_rdata;
          if (requeue) begin
            tail_q[taken_port_q] <= taken_child_q;
          end
        end
      end

      // Park in phase 1
      if (phase_i && park_valid_i && !park_listed) begin
        tail_q[park_port_i] <= park_child_i;
        if (!nonempty_q[park_port_i]) begin
          nonempty_q[park_port_i] <= 1'b1;
          head_q[park_port_i] <= park_child_i;
        end
      end

      // A release starts a drain, or extends one under way to the current tail.
      for (int p = 0; p < NumPorts; p++) begin
        if (|(pause_q[p] & ~pause_i[p]) && nonempty_q[p]) begin
          drain_q[p] <= 1'b1;
          last_q[p]  <= tail_q[p];
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  // Parked flags and membership as written, for the bench and the checks.
  logic [1:0] parked_model[NumSubscribers];
  logic listed_model[NumSubscribers];

  always_ff @(posedge clk_i) begin
    if (state_we) begin
      parked_model[state_waddr] <= (parked_model[state_waddr] & ~state_wmask[1:0])
          | (state_wdata[1:0] & state_wmask[1:0]);
      if (state_wmask[ListedBit]) begin
        listed_model[state_waddr] <= state_wdata[ListedBit];
      end
    end
  end

  a_drain_head_listed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      drain_valid_o |-> listed_model[drain_child_o]);

  a_drain_commit_follows_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i) drain_commit_i |-> taken_q && !phase_i);

  a_drain_head_unchanged :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      drain_commit_i |-> head_q[taken_port_q] == taken_child_q);

  a_drain_child_queried :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      drain_commit_i |-> query_child_i == taken_child_q);

  a_one_parked_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      !(unpark_valid_i && drain_commit_i));

  a_query_parked_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      (unpark_valid_i || add_class_valid_i || drain_commit_i)
      |-> query_parked_o == parked_model[query_child_i]
      && query_listed_o == listed_model[query_child_i]);

  a_park_listed_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      park_valid_i |-> park_listed == listed_model[park_child_i]);

  a_park_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i) park_valid_i |-> $past(
      park_read_i
  ));

  a_park_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i) park_valid_i |-> phase_i);
`endif

endmodule

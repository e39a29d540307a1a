// Child flags of one scheduling level in three read copies, with the wheel sets of squashes.
module tu_node_flags #(
    parameter  int unsigned NumChildren = 4096,
    parameter  int unsigned Width       = 13,
    parameter  int unsigned WheelBit    = 0,
    localparam int unsigned ChildWidth  = (NumChildren > 1) ? $clog2(NumChildren) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic phase_i,
    input logic init_done_i,

    // READS
    input  logic [2:0]                 re_i,
    input  logic [2:0][ChildWidth-1:0] raddr_i,
    output logic [2:0][     Width-1:0] rdata_o,  // wheel sets in flight merged

    // INSERTION (phase 0) AND APPLY (phase 1)
    input logic                  we_i,
    input logic [ChildWidth-1:0] waddr_i,
    input logic [     Width-1:0] wdata_i,

    // SQUASH FOR PIR
    input logic                  wheel_set_i,    // phase 1
    input logic [ChildWidth-1:0] wheel_child_i,
    input logic                  commit_i,       // insertion commit, phase 0
    input logic [ChildWidth-1:0] commit_child_i
);

  typedef logic [ChildWidth-1:0] child_t;
  typedef logic [Width-1:0] flags_t;

  // DELAYED WHEEL SETS
  // A squash sets the wheel flag in phase 1, where the apply owns the write port. The set
  // is written two slots later, in the phase 1 that the squashed decision leaves without
  // an apply, and until then every read merges it. An insertion commit of the same child
  // writes the merged flag itself and drops the set, so a wheel return in between is not
  // undone.
  logic   [1:0] pending_q;
  child_t [1:0] pending_child_q;
  child_t [2:0] raddr_q;

  function automatic logic pending(child_t child);
    return (pending_q[0] && pending_child_q[0] == child)
        || (pending_q[1] && pending_child_q[1] == child);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      pending_child_q <= '0;
    end else if (phase_i) begin
      pending_q <= {pending_q[0], wheel_set_i};
      pending_child_q <= {pending_child_q[0], wheel_child_i};
    end else if (commit_i) begin
      for (int i = 0; i < 2; i++) begin
        if (pending_child_q[i] == commit_child_i) begin
          pending_q[i] <= 1'b0;
        end
      end
    end
  end

  // RAM WRITES
  logic   ram_we;
  child_t ram_waddr;
  flags_t ram_wdata;
  flags_t ram_wmask;

  always_comb begin
    ram_we = we_i;
    ram_waddr = waddr_i;
    ram_wdata = wdata_i;
    ram_wmask = '1;
    if (phase_i && pending_q[1]) begin
      ram_we = 1'b1;
      ram_waddr = pending_child_q[1];
      ram_wdata = flags_t'(1) << WheelBit;
      ram_wmask = flags_t'(1) << WheelBit;
    end
  end

  // COPIES
  // All copies take every write, so each gives one read per cycle.
  flags_t [2:0] ram_rdata;

  for (genvar copy = 0; copy < 3; copy++) begin : gen_copy
    tu_node_ram #(
        .Depth(NumChildren),
        .Width(Width)
    ) u_flags_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (re_i[copy]),
        .raddr_i(raddr_i[copy]),
        .rdata_o(ram_rdata[copy]),
        .we_i   (ram_we),
        .waddr_i(ram_waddr),
        .wdata_i(ram_wdata),
        .wmask_i(ram_wmask)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        raddr_q[copy] <= '0;
      end else if (re_i[copy]) begin
        raddr_q[copy] <= raddr_i[copy];
      end
    end

    assign rdata_o[copy] = ram_rdata[copy] | (flags_t'(pending(raddr_q[copy])) << WheelBit);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  a_wheel_write_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      phase_i && pending_q[1] |-> !we_i);

  a_wheel_set_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i) wheel_set_i |-> phase_i);

  a_commit_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i) commit_i |-> !phase_i);
`endif

endmodule

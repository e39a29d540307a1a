// Strict, committed and excess child lists of one scheduling level, with node DRR state.
module tu_node_list
  import tu_pkg::*;
#(
    parameter int unsigned NumParents = 512,
    parameter int unsigned NumChildren = 4096,
    parameter int unsigned ConfigWidth = NodeQuantumWidth + 1,
    parameter logic [ConfigWidth-1:0] ConfigReset = '0,
    parameter bit SharedBulk = 1'b1,  // committed and excess listings exclude each other
    parameter int unsigned MaxPacketBytes = 9216,
    localparam int unsigned ParentWidth = (NumParents > 1) ? $clog2(NumParents) : 1,
    localparam int unsigned ChildWidth = (NumChildren > 1) ? $clog2(NumChildren) : 1,
    localparam int unsigned DeficitWidth = NodeQuantumWidth + 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic phase_i,
    input logic init_done_i,

    // INITIALIZATION
    input logic                  init_valid_i,
    input logic [ChildWidth-1:0] init_child_i,

    // PICK
    input  logic  [ParentWidth-1:0]      pick_parent_i,
    input  tier_e                        pick_tier_i,
    output logic                         pick_nonempty_o,
    output logic  [ ChildWidth-1:0]      pick_head_o,
    output logic                         pick_head_live_o,
    output logic                         pick_head_positive_o,
    output logic                         pick_head_strict_o,
    output logic                         pick_has_second_o,
    output logic  [ ChildWidth-1:0]      pick_second_o,
    output logic                         pick_second_live_o,
    output logic                         pick_second_positive_o,
    output logic                         pick_second_strict_o,
    output logic  [ NumParents-1:0][2:0] parent_nonempty_o,

    // INSERTION
    input  logic                   ins_read_i,          // phase 1
    input  logic [ ChildWidth-1:0] ins_child_i,
    output logic [ConfigWidth-1:0] ins_config_o,        // next phase 0
    output logic                   ins_busy_o,
    input  logic                   ins_commit_i,        // phase 0
    input  logic [ParentWidth-1:0] ins_parent_i,
    input  logic [            2:0] ins_set_listed_i,
    input  logic                   ins_set_bulk_i,
    input  logic                   ins_to_excess_i,
    input  logic                   ins_to_committed_i,
    input  logic                   ins_wheel_set_i,
    input  logic                   ins_wheel_clear_i,
    input  logic                   ins_config_we_i,
    input  logic [ConfigWidth-1:0] ins_config_data_i,
    input  logic [ConfigWidth-1:0] ins_config_mask_i,
    output logic [            2:0] ins_became_live_o,

    // APPLY
    input logic apply_valid_i,  // read in phase 0, commit in phase 1
    input logic [ChildWidth-1:0] apply_child_i,
    input logic [ParentWidth-1:0] apply_parent_i,
    input tier_e apply_tier_i,
    input logic apply_rotate_i,
    input logic apply_pop_i,
    input logic apply_sent_i,
    input logic signed [DeficitWidth-1:0] apply_charge_i,
    input logic apply_work_left_i,  // phase 1
    input logic apply_keep_deficit_i,
    output logic [ConfigWidth-1:0] apply_config_o,  // phase 1
    output logic [2:0] apply_parent_nonempty_o,

    // SQUASH FOR PIR
    input logic                  wheel_set_i,   // phase 1
    input logic [ChildWidth-1:0] wheel_child_i
);

  typedef logic [ChildWidth-1:0] child_t;
  typedef logic signed [DeficitWidth-1:0] deficit_t;

  typedef struct packed {
    logic   nonempty;
    logic   has_second;
    child_t head;
    child_t second;
    child_t tail;
  } list_t;

  localparam int unsigned StrictBit = NodeQuantumWidth;
  localparam deficit_t DeficitFloor = -deficit_t'(6 * (MaxPacketBytes + 128));

  // LIST OPERATIONS
  function automatic list_t list_append(list_t list, child_t child);
    list_t result = list;
    if (!list.nonempty) begin
      result.nonempty = 1'b1;
      result.has_second = 1'b0;
      result.head = child;
      result.second = child;
      result.tail = child;
    end else begin
      if (!list.has_second) begin
        result.has_second = 1'b1;
        result.second = child;
      end
      result.tail = child;
    end
    return result;
  endfunction

  function automatic list_t list_pop(list_t list, child_t next);
    list_t result = list;
    if (!list.has_second) begin
      result.nonempty = 1'b0;
    end else begin
      result.head = list.second;
      if (list.second == list.tail) begin
        result.has_second = 1'b0;
      end else begin
        result.second = next;
      end
    end
    return result;
  endfunction

  function automatic deficit_t quantum_of(logic [NodeQuantumWidth-1:0] quantum);
    return deficit_t'({1'b0, quantum});
  endfunction

  // STATE
  list_t  [2:0] list_q      [ NumParents];
  logic   [2:0] entry_q     [NumChildren];
  logic   [2:0] listed_q    [NumChildren];
  logic         wheel_q     [NumChildren];
  logic         excess_q    [NumChildren];
  logic         positive_q  [NumChildren];
  logic         strict_q    [NumChildren];
  child_t       ins_child_q;

  // PICK VIEW
  list_t        pick_list;

  function automatic logic live(child_t child, tier_e tier);
    return entry_q[child][tier] && listed_q[child][tier] && !wheel_q[child];
  endfunction

  assign pick_list = list_q[pick_parent_i][pick_tier_i];
  assign pick_nonempty_o = pick_list.nonempty;
  assign pick_head_o = pick_list.head;
  assign pick_head_live_o = live(pick_list.head, pick_tier_i);
  assign pick_head_positive_o = positive_q[pick_list.head];
  assign pick_head_strict_o = strict_q[pick_list.head];
  assign pick_has_second_o = pick_list.has_second;
  assign pick_second_o = pick_list.second;
  assign pick_second_live_o = live(pick_list.second, pick_tier_i);
  assign pick_second_positive_o = positive_q[pick_list.second];
  assign pick_second_strict_o = strict_q[pick_list.second];

  for (genvar p = 0; p < NumParents; p++) begin : gen_nonempty
    for (genvar t = 0; t < 3; t++) begin : gen_tier
      assign parent_nonempty_o[p][t] = list_q[p][t].nonempty;
    end
  end

  // RAMS
  logic deficit_re;
  child_t deficit_raddr;
  deficit_t deficit_rdata;
  logic deficit_we;
  child_t deficit_waddr;
  deficit_t deficit_wdata;

  logic config_re;
  logic [ConfigWidth-1:0] config_rdata;
  logic config_we;
  child_t config_waddr;
  logic [ConfigWidth-1:0] config_wdata;
  logic [ConfigWidth-1:0] config_wmask;

  logic [2:0] link_we;
  child_t [2:0] link_waddr;
  child_t [2:0] link_wdata;
  child_t [2:0] link_rdata;

  // Apply reads in phase 0 and writes in phase 1; insertion reads in phase 1 and
  // writes in the following phase 0. The bypass in tu_node_ram covers the overlap.
  assign deficit_re = phase_i ? ins_read_i : apply_valid_i;
  assign deficit_raddr = phase_i ? ins_child_i : apply_child_i;
  assign config_re = deficit_re;

  tu_node_ram #(
      .Depth(NumChildren),
      .Width(DeficitWidth)
  ) u_deficit_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (deficit_re),
      .raddr_i(deficit_raddr),
      .rdata_o(deficit_rdata),
      .we_i   (deficit_we),
      .waddr_i(deficit_waddr),
      .wdata_i(deficit_wdata),
      .wmask_i('1)
  );

  tu_node_ram #(
      .Depth(NumChildren),
      .Width(ConfigWidth)
  ) u_config_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (config_re),
      .raddr_i(deficit_raddr),
      .rdata_o(config_rdata),
      .we_i   (config_we),
      .waddr_i(config_waddr),
      .wdata_i(config_wdata),
      .wmask_i(config_wmask)
  );

  for (genvar t = 0; t < 3; t++) begin : gen_link
    tu_node_ram #(
        .Depth(NumChildren),
        .Width(ChildWidth)
    ) u_link_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (!phase_i && apply_valid_i && apply_tier_i == tier_e'(t)),
        .raddr_i(list_q[apply_parent_i][t].second),
        .rdata_o(link_rdata[t]),
        .we_i   (link_we[t]),
        .waddr_i(link_waddr[t]),
        .wdata_i(link_wdata[t]),
        .wmask_i('1)
    );
  end

  assign ins_config_o   = config_rdata;
  assign apply_config_o = config_rdata;

  // INSERTION COMMIT
  child_t ins_child;
  logic [2:0] ins_listed;
  logic ins_excess;
  logic ins_wheel;
  logic [2:0] ins_link;
  logic [2:0] ins_live_old;
  logic [2:0] ins_live_new;
  deficit_t ins_deficit;
  logic ins_deficit_write;
  list_t [2:0] ins_list;

  assign ins_child  = ins_child_q;
  assign ins_busy_o = |entry_q[ins_child] || |listed_q[ins_child] || wheel_q[ins_child];

  always_comb begin
    logic bulk;
    ins_excess = ins_to_excess_i ? 1'b1 : ins_to_committed_i ? 1'b0 : excess_q[ins_child];
    ins_wheel  = ins_wheel_set_i ? 1'b1 : ins_wheel_clear_i ? 1'b0 : wheel_q[ins_child];
    ins_listed = listed_q[ins_child] | ins_set_listed_i;
    if (SharedBulk) begin
      bulk = ins_listed[TierCommitted] || ins_listed[TierExcess] || ins_set_bulk_i;
      ins_listed[TierCommitted] = bulk && !ins_excess;
      ins_listed[TierExcess] = bulk && ins_excess;
    end
    for (int t = 0; t < 3; t++) begin
      ins_live_old[t] = entry_q[ins_child][t] && listed_q[ins_child][t] && !wheel_q[ins_child];
      ins_link[t] = ins_commit_i && ins_listed[t] && !ins_wheel && !entry_q[ins_child][t];
      ins_live_new[t] = (entry_q[ins_child][t] || ins_link[t]) && ins_listed[t] && !ins_wheel;
      ins_list[t] = list_append(list_q[ins_parent_i][t], ins_child);
    end
    ins_deficit = deficit_rdata;
    ins_deficit_write = (ins_link[TierCommitted] || ins_link[TierExcess]) && deficit_rdata <= 0;
    if (ins_deficit_write) begin
      ins_deficit = deficit_rdata + quantum_of(config_rdata[NodeQuantumWidth-1:0]);
    end
  end

  assign ins_became_live_o = ins_commit_i ? ins_live_new & ~ins_live_old : '0;

  // APPLY COMMIT
  logic apply_commit;
  list_t apply_list;
  list_t apply_list_new;
  logic apply_head;
  logic apply_bulk;
  logic [2:0] apply_listed;
  logic apply_live_now;
  logic apply_live_after;
  logic apply_do_pop;
  logic apply_do_rotate;
  deficit_t apply_deficit;
  deficit_t apply_charged;
  deficit_t apply_refilled;
  child_t apply_next;

  assign apply_commit = phase_i && apply_valid_i;
  assign apply_list   = list_q[apply_parent_i][apply_tier_i];
  assign apply_next   = link_rdata[apply_tier_i];
  assign apply_head   = apply_list.nonempty && apply_list.head == apply_child_i;
  assign apply_bulk   = apply_tier_i != TierStrict;

  always_comb begin
    deficit_t quantum;
    quantum = quantum_of(config_rdata[NodeQuantumWidth-1:0]);
    apply_listed = listed_q[apply_child_i];
    if (!apply_rotate_i && !apply_work_left_i) begin
      if (SharedBulk && apply_bulk) begin
        apply_listed[TierCommitted] = 1'b0;
        apply_listed[TierExcess] = 1'b0;
      end else begin
        apply_listed[apply_tier_i] = 1'b0;
      end
    end
    apply_live_now = entry_q[apply_child_i][apply_tier_i]
        && listed_q[apply_child_i][apply_tier_i] && !wheel_q[apply_child_i];
    apply_live_after = entry_q[apply_child_i][apply_tier_i] && apply_listed[apply_tier_i]
        && !wheel_q[apply_child_i];
    // Both sums are formed in parallel so the rotation choice is one adder deep.
    apply_charged = deficit_rdata - (apply_bulk ? apply_charge_i : '0);
    apply_refilled = deficit_rdata - (apply_bulk ? apply_charge_i : '0) + quantum;
    apply_deficit = apply_charged;
    apply_do_pop = 1'b0;
    apply_do_rotate = 1'b0;
    if (apply_rotate_i) begin
      // A head that turned positive since its pick keeps its place and its deficit.
      if (apply_head && apply_live_now && (!apply_bulk || apply_charged <= 0)) begin
        apply_do_rotate = 1'b1;
        if (apply_bulk) begin
          apply_deficit = apply_refilled;
        end
      end else if (apply_head && !apply_live_now) begin
        apply_do_pop = 1'b1;
      end
    end else begin
      if (apply_head && !apply_live_after) begin
        apply_do_pop = 1'b1;
      end else if (apply_head && !apply_pop_i) begin
        if (!apply_bulk) begin
          apply_do_rotate = apply_sent_i;
        end else if (apply_charged <= 0) begin
          apply_do_rotate = 1'b1;
          apply_deficit   = apply_refilled;
        end
      end
      // Going idle clears a positive deficit and keeps a debt.
      if (apply_bulk && !apply_work_left_i && !apply_keep_deficit_i && apply_deficit > 0) begin
        apply_deficit = '0;
      end
    end
    if (!apply_valid_i) begin
      apply_do_pop = 1'b0;
      apply_do_rotate = 1'b0;
    end
    apply_list_new = apply_list;
    if (apply_do_pop) begin
      apply_list_new = list_pop(apply_list, apply_next);
    end else if (apply_do_rotate) begin
      apply_list_new = list_append(list_pop(apply_list, apply_next), apply_child_i);
    end
  end

  always_comb begin
    for (int t = 0; t < 3; t++) begin
      apply_parent_nonempty_o[t] = list_q[apply_parent_i][t].nonempty;
    end
    apply_parent_nonempty_o[apply_tier_i] = apply_list_new.nonempty;
  end

  // RAM WRITES
  always_comb begin
    deficit_we = 1'b0;
    deficit_waddr = ins_child;
    deficit_wdata = ins_deficit;
    config_we = 1'b0;
    config_waddr = ins_child;
    config_wdata = ins_config_data_i;
    config_wmask = ins_config_mask_i;
    link_we = '0;
    link_waddr = '0;
    link_wdata = '0;
    if (init_valid_i) begin
      deficit_we = 1'b1;
      deficit_waddr = init_child_i;
      deficit_wdata = '0;
      config_we = 1'b1;
      config_waddr = init_child_i;
      config_wdata = ConfigReset;
      config_wmask = '1;
    end else if (!phase_i) begin
      deficit_we = ins_commit_i && ins_deficit_write;
      config_we  = ins_commit_i && ins_config_we_i;
      for (int t = 0; t < 3; t++) begin
        link_we[t] = ins_link[t] && list_q[ins_parent_i][t].nonempty;
        link_waddr[t] = list_q[ins_parent_i][t].tail;
        link_wdata[t] = ins_child;
      end
    end else begin
      deficit_we = apply_commit;
      deficit_waddr = apply_child_i;
      deficit_wdata = apply_deficit;
      if (apply_commit && apply_do_rotate && apply_list.has_second) begin
        link_we[apply_tier_i] = 1'b1;
        link_waddr[apply_tier_i] = apply_list.tail;
        link_wdata[apply_tier_i] = apply_child_i;
      end
    end
  end

  // FLAGS AND LISTS
  // These arrays behave as register files. The initialization sweep clears them one entry
  // per cycle before any decision or insertion starts, so they need no reset network.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ins_child_q <= '0;
    end else if (phase_i && ins_read_i) begin
      ins_child_q <= ins_child_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_valid_i) begin
      entry_q[init_child_i] <= '0;
      listed_q[init_child_i] <= '0;
      wheel_q[init_child_i] <= 1'b0;
      excess_q[init_child_i] <= 1'b0;
      positive_q[init_child_i] <= 1'b0;
      strict_q[init_child_i] <= ConfigReset[StrictBit];
      if (32'(init_child_i) < NumParents) begin
        list_q[ParentWidth'(init_child_i)] <= '0;
      end
    end else begin
      if (!phase_i && ins_commit_i) begin
        for (int t = 0; t < 3; t++) begin
          if (ins_link[t]) begin
            list_q[ins_parent_i][t] <= ins_list[t];
          end
        end
        entry_q[ins_child]  <= entry_q[ins_child] | ins_link;
        listed_q[ins_child] <= ins_listed;
        excess_q[ins_child] <= ins_excess;
        wheel_q[ins_child]  <= ins_wheel;
        if (ins_deficit_write) begin
          positive_q[ins_child] <= ins_deficit > 0;
        end
        if (ins_config_we_i && ins_config_mask_i[StrictBit]) begin
          strict_q[ins_child] <= ins_config_data_i[StrictBit];
        end
      end

      if (apply_commit) begin
        list_q[apply_parent_i][apply_tier_i] <= apply_list_new;
        listed_q[apply_child_i] <= apply_listed;
        if (apply_do_pop) begin
          entry_q[apply_child_i][apply_tier_i] <= 1'b0;
        end
        positive_q[apply_child_i] <= apply_deficit > 0;
      end

      if (phase_i && wheel_set_i) begin
        wheel_q[wheel_child_i] <= 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  property list_shape(list_t list);
    @(posedge clk_i) disable iff (!rst_ni || !init_done_i)
        list.nonempty |-> (list.has_second ? list.head != list.second : list.head == list.tail);
  endproperty

  a_pick_list_shape :
  assert property (list_shape(pick_list));

  a_apply_list_shape :
  assert property (list_shape(apply_list));

  // Every head and tail carries the entry flag of its list.
  a_pick_head_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      pick_list.nonempty |-> entry_q[pick_list.head][pick_tier_i]
      && entry_q[pick_list.tail][pick_tier_i]);

  a_pick_second_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      pick_list.has_second |-> entry_q[pick_list.second][pick_tier_i]);

  // A child is never linked into a list where it already has an entry.
  a_no_double_link :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      ins_commit_i && !phase_i |-> (ins_link & entry_q[ins_child]) == '0);

  a_rotate_only_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      apply_commit && (apply_do_rotate || apply_do_pop) |-> apply_head);

  a_deficit_below_quantum :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      apply_commit |-> apply_deficit <= quantum_of(
      config_rdata[NodeQuantumWidth-1:0]
  ) + deficit_t'(MaxPacketBytes));

  a_deficit_above_floor :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      apply_commit |-> apply_deficit > DeficitFloor);

  a_insert_deficit_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      ins_commit_i && !phase_i && ins_deficit_write |-> ins_deficit <= quantum_of(
      config_rdata[NodeQuantumWidth-1:0]
  ));

  a_apply_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !init_done_i)
      apply_valid_i && !phase_i |=> apply_valid_i && $stable(
      apply_child_i
  ));
`endif

endmodule

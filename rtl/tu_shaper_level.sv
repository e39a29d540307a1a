// CIR and PIR buckets of one level of the tree, with their update pipeline and returns.
module tu_shaper_level
  import tu_pkg::*;
#(
    parameter int unsigned Entries = 4096,
    parameter bit HasWheel = 1'b1,
    parameter level_e Level = LevelSubscriber,
    parameter int unsigned WheelSlots = 4096,
    parameter int unsigned ShortEntries = 32,
    parameter int unsigned EventDepth = 32,
    parameter type shaper_event_t = tu_pkg::shaper_event_t,
    localparam int unsigned NodeWidth = width_of(Entries),
    localparam int unsigned FlagEntries = HasWheel ? 1 : Entries
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic phase_i,
    output logic init_done_o,

    input logic      [ShaperTimeWidth-1:0] now_i,      // op time, three cycles ahead
    input overhead_t                       overhead_i,

    // DECISIONS
    input  logic                    dec_valid_i,
    input  logic    [NodeWidth-1:0] dec_node_i,
    input  logic                    check_valid_i,
    input  length_t                 check_length_i,
    output logic                    ok_o,
    output logic                    hold_o,
    input  logic                    squash_i,
    input  logic                    commit_valid_i,
    input  logic    [NodeWidth-1:0] commit_node_i,
    output logic                    spend_valid_o,
    output logic                    spend_pir_o,
    output logic                    spend_cir_o,
    output bound_t                  spend_bound_o,

    // TABLE
    input  logic                           batch_i,         // a shadow batch commits
    input  logic                           table_valid_i,
    input  logic                           table_write_i,
    input  logic           [NodeWidth-1:0] table_node_i,
    input  shaper_config_t                 table_config_i,
    output logic                           table_done_o,
    output shaper_entry_t                  table_entry_o,

    // EVENTS AND LEVELS
    output logic                            event_valid_o,
    input  logic                            event_ready_i,
    output shaper_event_t                   event_o,
    output logic          [FlagEntries-1:0] pir_ok_o,
    output logic          [FlagEntries-1:0] cir_ok_o
);

  localparam int unsigned BucketWidth = 55;  // bytes with 32 fraction bits, one spare
  localparam int unsigned FractionBits = 32;
  localparam int unsigned ByteWidth = 24;
  localparam int unsigned HistoryDepth = 4;
  localparam int unsigned FifoDepth = EventDepth;
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned FifoReserve = 8;  // covers the four entries of service ops in flight
  localparam int unsigned RefreshPeriodWidth = 6;  // one refresh every 64 slots
  localparam int unsigned TableWaitCycles = 8;
  localparam int unsigned PartialWidth = 25;
  localparam int unsigned Stages = 5;

  if (EventDepth < 16) begin : gen_event_depth_check
    $error("EventDepth must be at least 16, twice the FIFO reserve");
  end

  typedef logic signed [BucketWidth-1:0] bucket_t;
  typedef logic signed [ByteWidth-1:0] bytes_t;
  typedef logic [ShaperTimeWidth-1:0] stamp_t;
  typedef logic [NodeWidth-1:0] node_t;
  typedef logic [NodeWidth:0] record_t;  // {waits for CIR, node}

  localparam bucket_t BurstMaxUnits = bucket_t'(1) <<< (20 + FractionBits);
  localparam bucket_t Floor = -BurstMaxUnits;
  localparam bucket_t Saturated = bucket_t'(1) <<< 53;

  // Every entry is open after reset, with full 1 MB buckets.
  localparam shaper_config_t ResetConfig = '{
      cir: '0,
      pir: '0,
      cbs: ShaperBurstWidth'(1 << 20),
      pbs: ShaperBurstWidth'(1 << 20),
      cir_step: '0,
      pir_step: '0,
      cir_recip: '0,
      pir_recip: '0
  };

  typedef struct packed {
    logic           pir_wait;    // PIR spent, in no list
    logic           cir_wait;    // CIR spent, in the excess tier
    logic           pir_linked;  // PIR record on the wheel or the short-wait list
    logic           cir_linked;  // CIR record likewise
    stamp_t         stamp;
    bucket_t        cir;
    bucket_t        pir;
    shaper_config_t setting;
  } state_t;

  localparam state_t ResetState = '{
      pir_wait: 1'b0,
      cir_wait: 1'b0,
      pir_linked: 1'b0,
      cir_linked: 1'b0,
      stamp: '0,
      cir: BurstMaxUnits,
      pir: BurstMaxUnits,
      setting: ResetConfig
  };

  typedef enum logic [2:0] {
    OpDecision,
    OpExamPir,
    OpExamCir,
    OpRefresh,
    OpTable
  } op_kind_e;

  typedef struct packed {
    logic     valid;
    op_kind_e kind;
    node_t    node;
    stamp_t   now;
    logic     killed;   // a decision met the node in flight, so the op writes nothing
    logic     blocked;  // decision read while a table command holds the node
    logic     checked;  // decision reached the S5 check
    logic     refused;  // this level's check was low
    logic     passed;   // decision committed
    logic     failed;   // decision squashed with this level's check low
    bytes_t   charge;
  } op_t;

  typedef struct packed {
    logic   valid;
    node_t  node;
    state_t state;
  } history_t;

  // FUNCTIONS
  function automatic bucket_t burst_units(logic [ShaperBurstWidth-1:0] burst);
    return bucket_t'(burst) <<< FractionBits;
  endfunction

  function automatic bucket_t step_units(shaper_step_t step);
    return (step.mantissa == '0) ? Saturated : bucket_t'(step.mantissa) <<< step.exponent;
  endfunction

  // Whole bytes, clipped, and 1 for a positive bucket below one byte so that a node
  // that can send never reads as empty.
  function automatic bound_t bound_of(bucket_t value);
    bucket_t bytes;
    bytes = value >>> FractionBits;
    if (value <= 0) return '0;
    if (bytes == 0) return bound_t'(1);
    if (bytes > bucket_t'({BoundWidth{1'b1}})) return '1;
    return bound_t'(bytes);
  endfunction

  // INITIALIZATION
  logic  init_valid;
  node_t init_node;
  logic  init_done;

  tu_init_sweep #(
      .Entries(Entries)
  ) u_init (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_o(init_valid),
      .addr_o (init_node),
      .done_o (init_done)
  );

  assign init_done_o = init_done;

  // OP ISSUE
  // Decisions read in phase 1 of S3. Phase 0 carries one service op: a table
  // command, a refresh, or a ready record of the short-wait list.
  op_t op_issue;
  op_t op_q[1:Stages];
  logic [FifoCountWidth-1:0] fifo_count;
  logic fifo_room;
  logic service_slot;
  logic table_pending_q;
  logic table_write_q;
  node_t table_node_q;
  shaper_config_t table_config_q;
  logic [$clog2(TableWaitCycles+1)-1:0] table_wait_q;
  logic block_q;
  logic table_issue;
  logic [RefreshPeriodWidth-1:0] refresh_count_q;
  logic refresh_pending_q;
  node_t refresh_node_q;
  logic refresh_issue;
  logic short_valid;
  record_t short_record;
  logic short_issue;
  logic wheel_busy;
  logic wheel_expiry_ready;

  // A table command raises no event, so it waits for no room in the event FIFO, which
  // the node scheduler does not drain during a batch. A single command waits until the
  // wheel has started the walks of the previous one, while a batch does not wait for
  // walks at all, because the walk can be held by a full list behind that same FIFO.
  assign fifo_room = 32'(fifo_count) + FifoReserve <= FifoDepth;
  assign service_slot = !phase_i && init_done && fifo_room;
  assign table_issue = !phase_i && init_done && table_pending_q && table_wait_q == '0
      && (batch_i ? wheel_expiry_ready : !wheel_busy);
  // A refresh raises no event, so it issues whatever the event queue holds. The sweep
  // period then holds while the node scheduler takes no events.
  assign refresh_issue = !phase_i && init_done && !table_issue && refresh_pending_q;
  assign short_issue = service_slot && !table_issue && !refresh_issue && short_valid;

  always_comb begin
    op_issue = '0;
    op_issue.now = now_i;
    if (phase_i) begin
      op_issue.valid = dec_valid_i;
      op_issue.kind = OpDecision;
      op_issue.node = dec_node_i;
      op_issue.blocked = block_q && table_node_q == dec_node_i;
    end else if (table_issue) begin
      op_issue.valid = 1'b1;
      op_issue.kind  = OpTable;
      op_issue.node  = table_node_q;
    end else if (refresh_issue) begin
      op_issue.valid = 1'b1;
      op_issue.kind  = OpRefresh;
      op_issue.node  = refresh_node_q;
    end else if (short_issue) begin
      op_issue.valid = 1'b1;
      op_issue.kind  = short_record[NodeWidth] ? OpExamCir : OpExamPir;
      op_issue.node  = short_record[NodeWidth-1:0];
    end
  end

  // A refresh that cannot issue in its slot stays pending, so the sweep period holds.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refresh_count_q <= '0;
      refresh_pending_q <= 1'b0;
      refresh_node_q <= '0;
    end else begin
      if (!phase_i) refresh_count_q <= refresh_count_q + 1'b1;
      if (!phase_i && (!HasWheel || refresh_count_q == '0)) refresh_pending_q <= 1'b1;
      else if (refresh_issue) refresh_pending_q <= 1'b0;
      if (refresh_issue) begin
        refresh_node_q <= (32'(refresh_node_q) == Entries - 1) ? '0 : refresh_node_q + 1'b1;
      end
    end
  end

  // KILLS
  // E4 sees every write of the four cycles before it, so a refresh or wheel visit
  // misses only a decision write in its own E4, and a decision read in the visit's
  // E1 misses the visit's write. The visit is dropped in those two cases, and the
  // decision's own write carries the same refill. A decision read that never reaches
  // the check writes nothing and drops nothing.
  logic dec_write;
  logic dec_charge;
  node_t dec_write_node;
  logic [Stages:0] kill;

  assign dec_charge = op_q[5].valid && op_q[5].kind == OpDecision && op_q[5].passed;
  assign dec_write = dec_charge || (op_q[5].valid && op_q[5].kind == OpDecision && op_q[5].failed);
  assign dec_write_node = op_q[5].node;

  // Only the op's identity is compared.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic service_op(op_t op);
    return op.valid && op.kind != OpDecision && op.kind != OpTable;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    kill = '0;
    kill[4] = service_op(op_q[4]) && dec_write && op_q[4].node == dec_write_node;
    kill[5] = service_op(op_q[5]) && op_q[4].valid && op_q[4].kind == OpDecision &&
        op_q[4].checked && op_q[4].node == op_q[5].node;
  end

  // PIPELINE REGISTERS
  logic check_ok;
  logic passed_now;
  logic failed_now;

  assign passed_now = op_q[4].valid && op_q[4].kind == OpDecision && op_q[4].checked
      && !op_q[4].blocked && !squash_i;
  assign failed_now = op_q[4].valid && op_q[4].kind == OpDecision && op_q[4].refused && squash_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 1; k <= Stages; k++) op_q[k] <= '0;
    end else begin
      op_q[1] <= op_issue;
      op_q[1].killed <= kill[0];
      for (int k = 2; k <= Stages; k++) begin
        op_q[k] <= op_q[k-1];
        op_q[k].killed <= op_q[k-1].killed || kill[k-1];
      end
      op_q[4].checked <= check_valid_i;
      op_q[4].refused <= check_valid_i && !check_ok;
      op_q[4].charge  <= bytes_t'(check_length_i) + bytes_t'(overhead_i);
      op_q[5].passed  <= passed_now;
      op_q[5].failed  <= failed_now;
    end
  end

  // STATE RAM
  state_t ram_read_state;
  logic   e5_write;
  node_t  e5_node;
  state_t e5_state;

  tu_ram_1r1w #(
      .Depth(Entries),
      .Width($bits(state_t))
  ) u_state (
      .clk_i  (clk_i),
      .re_i   (op_issue.valid),
      .raddr_i(op_issue.node),
      .rdata_o(ram_read_state),
      .we_i   (init_valid || e5_write),
      .waddr_i(init_valid ? init_node : e5_node),
      .wdata_i(init_valid ? ResetState : e5_state),
      .wmask_i('1)
  );

  // WRITE HISTORY
  history_t history_q[HistoryDepth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < HistoryDepth; k++) history_q[k] <= '0;
    end else begin
      history_q[0] <= '{valid: e5_write, node: e5_node, state: e5_state};
      for (int k = 1; k < HistoryDepth; k++) history_q[k] <= history_q[k-1];
    end
  end

  // REFILL
  logic [PartialWidth-1:0] pir_low;
  logic [PartialWidth-1:0] pir_high;
  logic [PartialWidth-1:0] cir_low;
  logic [PartialWidth-1:0] cir_high;
  bucket_t cir_refill;
  bucket_t pir_refill;

  tu_shaper_refill u_cir_refill (
      .clk_i   (clk_i),
      .step_i  (ram_read_state.setting.cir_step),
      .now_i   (op_q[1].now),
      .stamp_i (ram_read_state.stamp),
      .low_o   (cir_low),
      .high_o  (cir_high),
      .refill_o(cir_refill)
  );

  tu_shaper_refill u_pir_refill (
      .clk_i   (clk_i),
      .step_i  (ram_read_state.setting.pir_step),
      .now_i   (op_q[1].now),
      .stamp_i (ram_read_state.stamp),
      .low_o   (pir_low),
      .high_o  (pir_high),
      .refill_o(pir_refill)
  );

  // CHECK
  // In E1 the decision two ahead is in E5 and the one ahead is checked.
  logic older_write;
  logic newer_same;

  assign older_write = dec_write && dec_write_node == op_q[1].node;
  assign newer_same = op_q[3].valid && op_q[3].kind == OpDecision && check_valid_i
      && op_q[3].node == op_q[1].node;

  tu_shaper_check u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pir_i          (ram_read_state.pir),
      .pbs_i          (ram_read_state.setting.pbs),
      .step_i         (ram_read_state.setting.pir_step),
      .now_i          (op_q[1].now),
      .older_write_i  (older_write),
      .newer_same_i   (newer_same),
      .newer_now_i    (op_q[3].now),
      .newer_charge_i (bytes_t'(check_length_i) + bytes_t'(overhead_i)),
      .history_pir_i  (history_q[0].state.pir),
      .history_stamp_i(history_q[0].state.stamp),
      .low_i          (pir_low),
      .high_i         (pir_high),
      .newer_passed_i (passed_now),
      .blocked_i      (op_q[2].blocked),
      .ok_o           (check_ok),
      .hold_o         (hold_o)
  );

  assign ok_o = check_ok;

  // FORWARDING
  // E4 takes the youngest write to the node made during the op's flight, or else the
  // RAM entry with its refill. A forwarded write is at most one step old.
  state_t state_q[2:4];
  state_t previous;
  bucket_t cir_step;
  bucket_t pir_step;
  shaper_config_t config_next;
  bucket_t cir_burst;
  bucket_t pir_burst;
  bucket_t cir_charge;
  bucket_t pir_charge;
  logic forwarded;

  always_ff @(posedge clk_i) begin
    state_q[2] <= ram_read_state;
    state_q[3] <= state_q[2];
    state_q[4] <= state_q[3];
  end

  always_comb begin
    previous  = state_q[4];
    forwarded = 1'b0;
    for (int k = HistoryDepth - 1; k >= 0; k--) begin
      if (history_q[k].valid && history_q[k].node == op_q[4].node) begin
        previous  = history_q[k].state;
        forwarded = 1'b1;
      end
    end

    if (!forwarded) begin
      cir_step = cir_refill;
      pir_step = pir_refill;
    end else if (previous.stamp != op_q[4].now) begin
      cir_step = step_units(previous.setting.cir_step);
      pir_step = step_units(previous.setting.pir_step);
    end else begin
      cir_step = (previous.setting.cir_step.mantissa == '0) ? Saturated : '0;
      pir_step = (previous.setting.pir_step.mantissa == '0) ? Saturated : '0;
    end

    // A table write settles at the old rate, caps at the new burst, and fills a bucket
    // that it opens.
    config_next = previous.setting;
    cir_burst   = burst_units(previous.setting.cbs);
    pir_burst   = burst_units(previous.setting.pbs);
    if (op_q[4].kind == OpTable && table_write_q) begin
      config_next = table_config_q;
      if (table_config_q.cbs < previous.setting.cbs) cir_burst = burst_units(table_config_q.cbs);
      if (table_config_q.pbs < previous.setting.pbs) pir_burst = burst_units(table_config_q.pbs);
      if (table_config_q.cir_step.mantissa == '0) cir_step = Saturated;
      if (table_config_q.pir_step.mantissa == '0) pir_step = Saturated;
    end

    // An open bucket is not charged.
    cir_charge = '0;
    pir_charge = '0;
    if (passed_now && op_q[4].charge > 0) begin
      if (previous.setting.cir_step.mantissa != '0)
        cir_charge = bucket_t'(op_q[4].charge) <<< FractionBits;
      if (previous.setting.pir_step.mantissa != '0)
        pir_charge = bucket_t'(op_q[4].charge) <<< FractionBits;
    end

    // A bucket below the floor is raised to it before the refill and the charge.
    if (previous.cir < Floor) previous.cir = Floor;
    if (previous.pir < Floor) previous.pir = Floor;
  end

  // E5 computes min(previous + step, burst) - charge with one add in the loop.
  state_t previous_q;
  shaper_config_t config_q;
  bucket_t cir_burst_less_step_q;
  bucket_t pir_burst_less_step_q;
  bucket_t cir_step_less_charge_q;
  bucket_t pir_step_less_charge_q;
  bucket_t cir_burst_less_charge_q;
  bucket_t pir_burst_less_charge_q;

  always_ff @(posedge clk_i) begin
    previous_q <= previous;
    config_q <= config_next;
    cir_burst_less_step_q <= cir_burst - cir_step;
    pir_burst_less_step_q <= pir_burst - pir_step;
    cir_step_less_charge_q <= cir_step - cir_charge;
    pir_step_less_charge_q <= pir_step - pir_charge;
    cir_burst_less_charge_q <= cir_burst - cir_charge;
    pir_burst_less_charge_q <= pir_burst - pir_charge;
  end

  // UPDATE
  op_t op5;
  bucket_t cir_next;
  bucket_t pir_next;
  logic cir_positive;
  logic pir_positive;
  logic retry;
  logic pir_wait;
  logic cir_wait;
  logic pir_linked;
  logic cir_linked;
  logic [1:0] event_count;
  shaper_event_e first_kind;
  logic arm;
  logic arm_cir;
  logic arm_now;
  logic expire_pir;
  logic expire_cir;

  assign op5 = op_q[5];
  assign cir_next = previous_q.cir > cir_burst_less_step_q ? cir_burst_less_charge_q
                                                         : previous_q.cir + cir_step_less_charge_q;
  assign pir_next = previous_q.pir > pir_burst_less_step_q ? pir_burst_less_charge_q
                                                         : previous_q.pir + pir_step_less_charge_q;
  assign cir_positive = cir_next > 0;
  assign pir_positive = pir_next > 0;
  assign e5_write = op5.valid && !op5.killed && !kill[Stages]
      && (op5.kind != OpDecision || op5.passed || op5.failed);
  assign e5_node = op5.node;
  assign retry = HasWheel && op5.valid && (op5.killed || kill[Stages])
      && op5.kind inside {OpExamPir, OpExamCir};

  tu_shaper_update u_update (
      .write_i       (HasWheel && e5_write),
      .retry_i       (retry),
      .decision_i    (op5.kind == OpDecision),
      .passed_i      (op5.passed),
      .exam_pir_i    (op5.kind == OpExamPir),
      .exam_cir_i    (op5.kind == OpExamCir),
      .table_i       (op5.kind == OpTable),
      .pir_positive_i(pir_positive),
      .cir_positive_i(cir_positive),
      .pir_wait_i    (previous_q.pir_wait),
      .cir_wait_i    (previous_q.cir_wait),
      .pir_linked_i  (previous_q.pir_linked),
      .cir_linked_i  (previous_q.cir_linked),
      .pir_wait_o    (pir_wait),
      .cir_wait_o    (cir_wait),
      .pir_linked_o  (pir_linked),
      .cir_linked_o  (cir_linked),
      .event_count_o (event_count),
      .first_kind_o  (first_kind),
      .arm_o         (arm),
      .arm_cir_o     (arm_cir),
      .arm_now_o     (arm_now),
      .expire_pir_o  (expire_pir),
      .expire_cir_o  (expire_cir)
  );

  always_comb begin
    e5_state = previous_q;
    e5_state.stamp = op5.now;
    e5_state.cir = cir_next;
    e5_state.pir = pir_next;
    e5_state.setting = config_q;
    e5_state.pir_wait = pir_wait;
    e5_state.cir_wait = cir_wait;
    e5_state.pir_linked = pir_linked;
    e5_state.cir_linked = cir_linked;
  end

  // SPEND RESULT
  logic   spend_valid_q;
  logic   spend_pir_q;
  logic   spend_cir_q;
  bound_t spend_bound_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spend_valid_q <= 1'b0;
      spend_pir_q   <= 1'b0;
      spend_cir_q   <= 1'b0;
      spend_bound_q <= '0;
    end else begin
      spend_valid_q <= dec_charge;
      spend_pir_q   <= !pir_positive;
      spend_cir_q   <= !cir_positive;
      spend_bound_q <= bound_of(pir_next);
    end
  end

  assign spend_valid_o = spend_valid_q;
  assign spend_pir_o   = spend_pir_q;
  assign spend_cir_o   = spend_cir_q;
  assign spend_bound_o = spend_bound_q;

  // TABLE COMMANDS
  // The node is held out of decisions from the request until the write, and the op
  // starts once every decision that read the node before the hold has written.
  logic table_end;

  assign table_end = op5.valid && op5.kind == OpTable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_pending_q <= 1'b0;
      table_write_q <= 1'b0;
      table_node_q <= '0;
      table_config_q <= ResetConfig;
      table_wait_q <= '0;
      block_q <= 1'b0;
    end else begin
      if (table_valid_i) begin
        table_pending_q <= 1'b1;
        table_write_q <= table_write_i;
        table_node_q <= table_node_i;
        table_config_q <= table_config_i;
        table_wait_q <= ($clog2(TableWaitCycles + 1))'(TableWaitCycles);
        block_q <= 1'b1;
      end else if (table_wait_q != '0) begin
        table_wait_q <= table_wait_q - 1'b1;
      end
      if (table_issue) table_pending_q <= 1'b0;
      if (table_end) block_q <= 1'b0;
    end
  end

  always_comb begin
    table_entry_o = '0;
    table_entry_o.cir = config_q.cir;
    table_entry_o.pir = config_q.pir;
    table_entry_o.cbs = config_q.cbs;
    table_entry_o.pbs = config_q.pbs;
    table_entry_o.cir_bucket = ShaperBucketBytesWidth'(cir_next >>> FractionBits);
    table_entry_o.pir_bucket = ShaperBucketBytesWidth'(pir_next >>> FractionBits);
    table_entry_o.pir_wait = HasWheel && pir_wait;
    table_entry_o.excess = HasWheel ? cir_wait : !cir_positive;
  end

  assign table_done_o = table_end;

  // PORT LEVELS
  if (HasWheel) begin : gen_no_levels
    assign pir_ok_o = '0;
    assign cir_ok_o = '0;
  end else begin : gen_levels
    logic [Entries-1:0] pir_ok_q;
    logic [Entries-1:0] cir_ok_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pir_ok_q <= '1;
        cir_ok_q <= '1;
      end else if (e5_write) begin
        pir_ok_q[e5_node] <= pir_positive;
        cir_ok_q[e5_node] <= cir_positive;
      end
    end

    assign pir_ok_o = pir_ok_q;
    assign cir_ok_o = cir_ok_q;
  end

  // EVENTS
  tu_shaper_events #(
      .Level(Level),
      .NodeWidth(NodeWidth),
      .Depth(FifoDepth),
      .shaper_event_t(shaper_event_t)
  ) u_events (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (event_count != '0),
      .pair_i       (event_count == 2'd2),
      .first_kind_i (first_kind),
      .node_i       (op5.node),
      .bound_i      (bound_of(pir_next)),
      .event_valid_o(event_valid_o),
      .event_ready_i(event_ready_i),
      .event_o      (event_o),
      .count_o      (fifo_count)
  );

  // RETURNS
  // Only a table write expires records, as a read leaves the rates as they are. A
  // record taken from the short-wait list after the table op issued is in a younger
  // visit, which reads the table op's write and returns or arms the node by the new
  // rate. Its expiry is dropped, because no part of the returns holds the record.
  logic pir_visit_behind;
  logic cir_visit_behind;

  always_comb begin
    pir_visit_behind = 1'b0;
    cir_visit_behind = 1'b0;
    for (int k = 1; k < Stages; k++) begin
      if (op_q[k].valid && op_q[k].node == op5.node) begin
        if (op_q[k].kind == OpExamPir) pir_visit_behind = 1'b1;
        if (op_q[k].kind == OpExamCir) cir_visit_behind = 1'b1;
      end
    end
  end

  if (HasWheel) begin : gen_returns
    tu_shaper_returns #(
        .Entries(Entries),
        .WheelSlots(WheelSlots),
        .ShortEntries(ShortEntries)
    ) u_returns (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .now_i          (now_i),
        .arm_valid_i    (arm),
        .arm_record_i   ({arm_cir, op5.node}),
        .arm_stamp_i    (op5.now),
        .arm_now_i      (arm_now),
        .arm_step_i     (arm_cir ? config_q.cir_step : config_q.pir_step),
        .arm_recip_i    (arm_cir ? config_q.cir_recip : config_q.pir_recip),
        .arm_shortfall_i(arm_cir ? -cir_next : -pir_next),
        .expire_pir_i   (expire_pir && table_write_q && !pir_visit_behind),
        .expire_cir_i   (expire_cir && table_write_q && !cir_visit_behind),
        .expire_node_i  (op5.node),
        .expire_due_i   (op5.now),
        .pop_valid_o    (short_valid),
        .pop_record_o   (short_record),
        .pop_i          (short_issue),
        .stall_i        (!service_slot || table_issue || refresh_issue),
        .busy_o         (wheel_busy),
        .expiry_ready_o (wheel_expiry_ready)
    );
  end else begin : gen_no_returns
    assign short_valid = 1'b0;
    assign short_record = '0;
    assign wheel_busy = 1'b0;
    assign wheel_expiry_ready = 1'b1;
  end

  // Commit records are checked against the pipeline by an assertion only, and a
  // level without returns arms nothing.
  logic unused;
  assign unused = ^{commit_node_i, arm, arm_cir, arm_now, expire_pir, expire_cir, cir_low, cir_high,
                    op5, pir_visit_behind, cir_visit_behind};

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  check_follows_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_valid_i |-> !phase_i && op_q[3].valid && op_q[3].kind == OpDecision);

  commit_matches_pipeline :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_valid_i |-> dec_charge && dec_write_node == commit_node_i);

  charge_has_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_charge |-> commit_valid_i);

  no_decision_during_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !init_done |-> !dec_valid_i && !table_valid_i);

  one_table_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_valid_i |-> !table_pending_q && !block_q);

  // The check is exact: a decision that passed finds its PIR bucket positive before its
  // own charge, and one refused by this level writes a bucket that is not positive.
  bucket_t pir_before_charge;
  assign pir_before_charge = pir_next + ((op5.charge > 0 && config_q.pir_step.mantissa != '0)
                                         ? bucket_t'(op5.charge) <<< FractionBits : bucket_t'(0));

  passed_check_matches_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_charge |-> pir_before_charge > 0);

  refused_check_matches_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_write && op5.failed |-> !pir_positive);

  // The spend result is the written entry, which the history holds for one cycle.
  spend_matches_written_bucket :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spend_valid_q |-> history_q[0].valid && spend_pir_q == (history_q[0].state.pir <= 0)
      && spend_cir_q == (history_q[0].state.cir <= 0)
      && spend_bound_q == bound_of(
      history_q[0].state.pir
  ));

  // Only visits push events, one entry each, and one issues only while the queue has
  // FifoReserve entries free. At most four are in flight from issue to the count
  // (cycles c to c + 6), so the queue never holds more than 28 entries and is never
  // full, whatever the node scheduler takes.
  localparam int unsigned ServiceOpsInFlight = 4;

  event_queue_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(fifo_count) <= FifoDepth - FifoReserve + ServiceOpsInFlight);

  only_visits_raise_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op5.valid && op5.kind inside {OpDecision, OpTable} |-> event_count == '0);

  if (HasWheel) begin : gen_wheel_assertions
    // A node that starts to wait, or that a visit leaves waiting, has a spent bucket.
    wait_starts_spent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        e5_write && pir_wait && !previous_q.pir_wait |-> !pir_positive);

    visit_keeps_spent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        e5_write && op5.kind == OpExamPir && pir_wait |-> !pir_positive);

    wait_is_armed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) e5_write && pir_wait |-> pir_linked);

    pir_record_only_while_waiting :
    assert property (@(posedge clk_i) disable iff (!rst_ni) e5_write && pir_linked |-> pir_wait);

    cir_record_only_in_excess :
    assert property (@(posedge clk_i) disable iff (!rst_ni) e5_write && cir_linked |-> cir_wait);

    excess_is_armed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        e5_write && cir_wait && !pir_wait |-> cir_linked);

    // Only the decisions in flight at a spend reach the check through a node that
    // waits, and they write it before its record can be visited.
    pir_visit_not_dropped :
    assert property (@(posedge clk_i) disable iff (!rst_ni) retry |-> op5.kind != OpExamPir);

    // The short-wait list registers the ready flags of a new step in time for the next
    // service op only when the step changes in phase 1.
    now_changes_in_phase_one :
    assert property (@(posedge clk_i) disable iff (!rst_ni) now_i != $past(now_i) |-> phase_i);
  end
`endif

endmodule

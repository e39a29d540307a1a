// CIR and PIR buckets of one level of the tree, with their update pipeline and wheel.
module tu_shaper_level
  import tu_pkg::*;
#(
    parameter int unsigned Entries = 4096,
    parameter bit HasWheel = 1'b1,
    parameter level_e Level = LevelSubscriber,
    parameter type shaper_event_t = tu_pkg::shaper_event_t,
    localparam int unsigned NodeWidth = width_of(Entries),
    localparam int unsigned FlagEntries = HasWheel ? 1 : Entries,
    localparam int unsigned ByteWidth = 24
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic phase_i,
    output logic init_done_o,

    input logic      [ShaperTimeWidth-1:0]                now_i,
    input overhead_t                                      overhead_i,
    input logic      [    MarginSlots-1:0][ByteWidth-1:0] check_threshold_i,
    input logic      [    MarginSlots-1:0][ByteWidth-1:0] return_threshold_i,

    // DECISIONS
    input  logic                    dec_valid_i,
    input  logic    [NodeWidth-1:0] dec_node_i,
    input  logic                    check_valid_i,
    input  length_t                 check_length_i,
    output logic                    ok_o,
    output logic                    hold_o,
    output margin_t                 margin_o,
    input  logic                    squash_i,
    input  logic                    commit_valid_i,
    input  logic    [NodeWidth-1:0] commit_node_i,

    // TABLE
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

  localparam int unsigned BucketWidth = 54;  // bytes with 32 fraction bits
  localparam int unsigned FractionBits = 32;
  localparam int unsigned HistoryDepth = 4;
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned RefreshPeriodWidth = 6;  // one refresh every 64 slots
  localparam int unsigned TableWaitCycles = 8;
  localparam int unsigned BusyEntries = 4;  // event FIFO fill that raises the return level
  localparam int unsigned ReturnTicksShift = 7;  // return level of 128 ticks of PIR

  typedef logic signed [BucketWidth-1:0] bucket_t;
  typedef logic signed [ByteWidth-1:0] bytes_t;
  typedef logic [ShaperTimeWidth-1:0] stamp_t;
  typedef logic [NodeWidth-1:0] node_t;

  // Every op leaves its pipeline this many cycles after its read, so the writes
  // that an op must see are the ones made during its own flight.
  localparam int unsigned Stages = 6;

  localparam bucket_t BurstMaxUnits = bucket_t'(1) <<< (20 + FractionBits);
  localparam bucket_t Floor = -BurstMaxUnits;
  // The reset rate is the top of the format, far above any port, so an
  // unconfigured node never waits.
  localparam logic [ShaperRecipWidth-1:0] ResetRecip = ShaperRecipWidth'(4097);
  localparam shaper_rate_t ResetRate = '{exponent: 5'd31, mantissa: 12'd4095};
  localparam shaper_config_t ResetConfig = '{
      cir: ResetRate,
      pir: ResetRate,
      cbs: ShaperBurstWidth'(1 << 20),
      pbs: ShaperBurstWidth'(1 << 20),
      cir_recip: ResetRecip,
      pir_recip: ResetRecip
  };

  typedef struct packed {
    logic           pir_wait;    // PIR spent, in no list
    logic           cir_wait;    // CIR spent, in the excess tier
    logic           pir_linked;  // PIR record on the wheel
    logic           cir_linked;  // CIR record on the wheel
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
    logic     killed;   // a decision met the node in flight, so the refill op is dropped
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

  function automatic bucket_t one_tick(shaper_rate_t rate);
    return bucket_t'(rate.mantissa) <<< (6'(rate.exponent) + 6'(ShaperRateShift));
  endfunction

  // Return level of a node spent while the events back up: 128 ticks of its PIR,
  // at most half its burst so that the wait never loses refill at the cap.
  function automatic bucket_t return_level(shaper_rate_t rate,
                                           logic [ShaperBurstWidth-1:0] burst);
    logic [63:0] ticks_worth;
    logic [63:0] half_burst;
    ticks_worth = 64'(rate.mantissa)
        << (7'(rate.exponent) + 7'(ShaperRateShift) + 7'(ReturnTicksShift));
    half_burst = 64'(burst) << (FractionBits - 1);
    return bucket_t'((ticks_worth < half_burst) ? ticks_worth : half_burst);
  endfunction

  // Refill of a product (mantissa x ticks) shifted by the exponent, saturated at the
  // largest burst so that a long idle time cannot wrap.
  function automatic bucket_t refill_units(logic [31:0] product, logic [4:0] exponent);
    logic [79:0] wide;
    wide = 80'(product) << (6'(exponent) + 6'(ShaperRateShift));
    return (wide > 80'(BurstMaxUnits)) ? BurstMaxUnits : bucket_t'(wide);
  endfunction

  // INITIALIZATION
  logic  init_done_q;
  node_t init_node_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_node_q <= '0;
    end else if (!init_done_q) begin
      init_node_q <= init_node_q + 1'b1;
      if (32'(init_node_q) == Entries - 1) init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  // OP ISSUE
  // Decisions read in phase 1 of S3. Phase 0 carries one service op: a table
  // command, a refresh every 64 slots, or a wheel record.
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
  node_t refresh_node_q;
  logic refresh_issue;
  logic wheel_pop_valid;
  logic [NodeWidth:0] wheel_pop_record;
  logic wheel_issue;

  assign fifo_room = 32'(fifo_count) + Stages + 2 <= FifoDepth;
  assign service_slot = !phase_i && init_done_q && fifo_room;
  assign table_issue = service_slot && table_pending_q && table_wait_q == '0;
  assign refresh_issue = service_slot && !table_issue && (!HasWheel || refresh_count_q == '0);
  assign wheel_issue = service_slot && !table_issue && !refresh_issue && wheel_pop_valid;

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
    end else if (wheel_issue) begin
      op_issue.valid = 1'b1;
      op_issue.kind  = wheel_pop_record[NodeWidth] ? OpExamCir : OpExamPir;
      op_issue.node  = wheel_pop_record[NodeWidth-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refresh_count_q <= '0;
      refresh_node_q  <= '0;
    end else begin
      if (!phase_i) refresh_count_q <= refresh_count_q + 1'b1;
      if (refresh_issue) begin
        refresh_node_q <= (32'(refresh_node_q) == Entries - 1) ? '0 : refresh_node_q + 1'b1;
      end
    end
  end

  // KILLS
  // A refill op is dropped when a decision reads or writes its node during its
  // flight, because the decision's own write carries the refill. Decisions are
  // then never forwarded a write from the cycle just before their own.
  logic dec_write;
  logic dec_charge;
  node_t dec_write_node;
  logic kill_issue;
  logic [Stages:1] kill_stage;

  // A decision refused by this level writes its refill with no charge, so that the
  // node can be put on the wheel.
  assign dec_charge = op_q[5].valid && op_q[5].kind == OpDecision && op_q[5].passed;
  assign dec_write = dec_charge || (op_q[5].valid && op_q[5].kind == OpDecision && op_q[5].failed);
  assign dec_write_node = op_q[5].node;

  // Only the op's identity is compared.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic kill_hit(op_t op);
    return op.valid && op.kind != OpDecision && op.kind != OpTable
        && ((dec_valid_i && phase_i && op.node == dec_node_i)
        || (dec_write && op.node == dec_write_node));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign kill_issue = kill_hit(op_issue);
  always_comb begin
    for (int k = 1; k <= Stages; k++) kill_stage[k] = k <= 4 && kill_hit(op_q[k]);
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
      op_q[1].killed <= kill_issue;
      for (int k = 2; k <= Stages; k++) begin
        op_q[k] <= op_q[k-1];
        op_q[k].killed <= op_q[k-1].killed || kill_stage[k-1];
      end
      op_q[4].checked <= check_valid_i;
      op_q[4].refused <= check_valid_i && !check_ok;
      op_q[4].charge  <= bytes_t'(check_length_i) + bytes_t'(overhead_i);
      op_q[5].passed  <= passed_now;
      op_q[5].failed  <= failed_now;
    end
  end

  // STATE RAM
  logic   ram_write;
  node_t  ram_write_node;
  state_t ram_write_state;
  state_t ram_read_state;
  logic   e5_write;
  node_t  e5_node;
  state_t e5_state;

  assign ram_write = !init_done_q || e5_write;
  assign ram_write_node = init_done_q ? e5_node : init_node_q;
  assign ram_write_state = init_done_q ? e5_state : ResetState;

  tu_ram_1r1w #(
      .Depth(Entries),
      .Width($bits(state_t))
  ) u_state (
      .clk_i  (clk_i),
      .re_i   (op_issue.valid),
      .raddr_i(op_issue.node),
      .rdata_o(ram_read_state),
      .we_i   (ram_write),
      .waddr_i(ram_write_node),
      .wdata_i(ram_write_state),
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

  // CHECK
  // E1 takes off the decision two ahead, which writes in E1, and E2 the one ahead,
  // whose squash comes in E2.
  logic older_passed;
  logic newer_passed;

  assign older_passed = op_q[5].valid && op_q[5].kind == OpDecision && op_q[5].passed
      && op_q[5].node == op_q[1].node;
  assign newer_passed = passed_now && op_q[4].node == op_q[2].node;

  tu_shaper_check u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pir_i         (ram_read_state.pir),
      .pbs_i         (ram_read_state.setting.pbs),
      .rate_i        (ram_read_state.setting.pir),
      .elapsed_i     (op_q[1].now - ram_read_state.stamp),
      .older_valid_i (older_passed),
      .older_charge_i(op_q[5].charge),
      .newer_valid_i (newer_passed),
      .newer_charge_i(op_q[4].charge),
      .blocked_i     (op_q[2].blocked),
      .room_i        (fifo_room),
      .threshold_i   (check_threshold_i),
      .length_i      (check_length_i),
      .ok_o          (check_ok),
      .hold_o        (hold_o),
      .margin_o      (margin_o)
  );

  assign ok_o = check_ok;

  // REFILL
  // E1 takes the RAM entry and the elapsed ticks, E2 multiplies, E3 shifts.
  state_t state_q[2:4];
  stamp_t elapsed_q;
  logic [31:0] cir_product_q;
  logic [31:0] pir_product_q;
  bucket_t cir_refill_q;
  bucket_t pir_refill_q;

  always_ff @(posedge clk_i) begin
    state_q[2] <= ram_read_state;
    state_q[3] <= state_q[2];
    state_q[4] <= state_q[3];
    elapsed_q <= op_q[1].now - ram_read_state.stamp;
    cir_product_q <= 32'(state_q[2].setting.cir.mantissa) * 32'(elapsed_q);
    pir_product_q <= 32'(state_q[2].setting.pir.mantissa) * 32'(elapsed_q);
    cir_refill_q <= refill_units(cir_product_q, state_q[3].setting.cir.exponent);
    pir_refill_q <= refill_units(pir_product_q, state_q[3].setting.pir.exponent);
  end

  // FORWARDING
  // E4 takes the youngest write to the node made during the op's flight, or else
  // the RAM entry with its refill. A forwarded write is at most one tick old.
  state_t previous;
  bucket_t cir_step;
  bucket_t pir_step;
  shaper_config_t config_next;
  bucket_t cir_burst;
  bucket_t pir_burst;
  bucket_t charge_units;
  logic forwarded;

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
      cir_step = cir_refill_q;
      pir_step = pir_refill_q;
    end else if (previous.stamp != op_q[4].now) begin
      cir_step = one_tick(previous.setting.cir);
      pir_step = one_tick(previous.setting.pir);
    end else begin
      cir_step = '0;
      pir_step = '0;
    end

    // A table write settles at the old rate and burst, then caps at the new burst.
    config_next = previous.setting;
    cir_burst   = burst_units(previous.setting.cbs);
    pir_burst   = burst_units(previous.setting.pbs);
    if (op_q[4].kind == OpTable && table_write_q) begin
      config_next = table_config_q;
      if (table_config_q.cbs < previous.setting.cbs) cir_burst = burst_units(table_config_q.cbs);
      if (table_config_q.pbs < previous.setting.pbs) pir_burst = burst_units(table_config_q.pbs);
    end

    charge_units = '0;
    if (passed_now && op_q[4].charge > 0) begin
      charge_units = bucket_t'(op_q[4].charge) <<< FractionBits;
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
  bucket_t return_level_q;
  logic busy_q;

  always_ff @(posedge clk_i) begin
    previous_q <= previous;
    return_level_q <= return_level(config_next.pir, config_next.pbs);
    config_q <= config_next;
    cir_burst_less_step_q <= cir_burst - cir_step;
    pir_burst_less_step_q <= pir_burst - pir_step;
    cir_step_less_charge_q <= cir_step - charge_units;
    pir_step_less_charge_q <= pir_step - charge_units;
    cir_burst_less_charge_q <= cir_burst - charge_units;
    pir_burst_less_charge_q <= pir_burst - charge_units;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) busy_q <= 1'b0;
    else busy_q <= 32'(fifo_count) >= BusyEntries;
  end

  // UPDATE
  op_t op5;
  bucket_t cir_next;
  bucket_t pir_next;
  logic cir_positive;
  logic pir_positive;
  logic pir_wait;
  logic cir_wait;
  logic pir_linked;
  logic cir_linked;
  logic arm;
  logic arm_cir;
  logic arm_retry;
  logic arm_now;
  logic event_room;
  bucket_t arm_shortfall;
  logic [1:0] event_count;
  shaper_event_e first_kind;
  shaper_event_e second_kind;

  bucket_t spend_level;
  bucket_t cir_shortfall;
  bucket_t pir_shortfall;

  assign op5 = op_q[5];
  assign event_room = 32'(fifo_count) + 4 <= FifoDepth;

  // A charge that spends PIR while the event FIFO backs up places the record at
  // the return level, so that the node sends several packets per wheel turn and
  // raises fewer events. Every other record is due when its bucket turns positive.
  assign spend_level = (op5.kind == OpDecision && op5.passed && busy_q) ? return_level_q : '0;
  assign cir_shortfall = cir_next > 0 ? '0 : -cir_next;
  assign pir_shortfall = pir_next > spend_level ? '0 : spend_level - pir_next;
  assign arm_shortfall = arm_cir ? cir_shortfall : pir_shortfall;
  assign cir_next = previous_q.cir > cir_burst_less_step_q ? cir_burst_less_charge_q
                                                         : previous_q.cir + cir_step_less_charge_q;
  assign pir_next = previous_q.pir > pir_burst_less_step_q ? pir_burst_less_charge_q
                                                         : previous_q.pir + pir_step_less_charge_q;
  assign cir_positive = cir_next > 0;
  assign pir_positive = pir_next > 0;
  assign e5_write = op5.valid && !op5.killed
      && (op5.kind != OpDecision || op5.passed || op5.failed);
  assign e5_node = op5.node;

  // Tier moves and wheel arming. Each op raises at most two events and arms at most
  // one record.
  always_comb begin
    pir_wait = previous_q.pir_wait;
    cir_wait = previous_q.cir_wait;
    pir_linked = previous_q.pir_linked && op5.kind != OpExamPir;
    cir_linked = previous_q.cir_linked && op5.kind != OpExamCir;
    arm = 1'b0;
    arm_cir = 1'b0;
    arm_retry = 1'b0;
    arm_now = 1'b0;
    event_count = '0;
    first_kind = ShaperPirSpent;
    second_kind = ShaperPirSpent;

    if (HasWheel && op5.valid && op5.killed && op5.kind inside {OpExamPir, OpExamCir}) begin
      // A dropped wheel visit is retried at the next tick.
      arm = 1'b1;
      arm_cir = op5.kind == OpExamCir;
      arm_retry = 1'b1;
    end else if (HasWheel && e5_write && op5.kind == OpDecision && op5.failed) begin
      // The squash has already put a refused node on the wheel, so it needs no
      // PirSpent. One still positive is returned at once when the FIFO has room.
      if (!pir_wait && pir_positive && event_room) begin
        event_count = 2'd1;
        first_kind  = ShaperPirReturn;
      end else if (!pir_wait) begin
        pir_wait = 1'b1;
        arm = !pir_linked;
        arm_now = pir_positive;
        pir_linked = 1'b1;
      end
    end else if (HasWheel && e5_write && op5.kind == OpDecision) begin
      if (!pir_positive && pir_wait) begin
        // already on the wheel
      end else if (!pir_positive) begin
        if (!cir_wait && !cir_positive) begin
          cir_wait = 1'b1;
          event_count = 2'd2;
          first_kind = ShaperCirSpent;
          second_kind = ShaperPirSpent;
        end else begin
          event_count = 2'd1;
          first_kind  = ShaperPirSpent;
        end
        pir_wait = 1'b1;
        arm = !pir_linked;
        pir_linked = 1'b1;
      end else if (!cir_positive && !cir_wait) begin
        cir_wait = 1'b1;
        event_count = 2'd1;
        first_kind = ShaperCirSpent;
        arm = !cir_linked;
        arm_cir = 1'b1;
        cir_linked = 1'b1;
      end else if (cir_positive && cir_wait) begin
        cir_wait = 1'b0;
        event_count = 2'd1;
        first_kind = ShaperCirReturn;
      end
    end else if (HasWheel && e5_write) begin
      // A waiting node returns from its own PIR record or a table command only.
      // Returned by a refresh or a CIR visit, it would leave a PIR record on the
      // wheel that delays its next wait.
      if (pir_wait && pir_positive && op5.kind inside {OpExamPir, OpTable}) begin
        pir_wait = 1'b0;
        event_count = 2'd1;
        first_kind = ShaperPirReturn;
        // When both buckets come back together the CIR return goes first, so the
        // node scheduler lists the node straight in the committed tier.
        if (cir_wait && cir_positive) begin
          cir_wait = 1'b0;
          event_count = 2'd2;
          first_kind = ShaperCirReturn;
          second_kind = ShaperPirReturn;
        end else if (cir_wait && !cir_linked) begin
          arm = 1'b1;
          arm_cir = 1'b1;
          cir_linked = 1'b1;
        end
      end else if (pir_wait) begin
        arm = !pir_linked;
        pir_linked = 1'b1;
      end else if (cir_wait && cir_positive) begin
        cir_wait = 1'b0;
        event_count = 2'd1;
        first_kind = ShaperCirReturn;
      end else if (cir_wait && !cir_linked) begin
        arm = 1'b1;
        arm_cir = 1'b1;
        cir_linked = 1'b1;
      end
    end
  end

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

  // TABLE COMMANDS
  // The node is held out of decisions from the request until the write, and the
  // op starts once every decision that read the node before the hold has written.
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
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .count_i           (event_count != '0),
      .second_i          (event_count == 2'd2),
      .first_kind_i      (first_kind),
      .second_kind_i     (second_kind),
      .node_i            (op5.node),
      .pir_i             (pir_next),
      .return_threshold_i(return_threshold_i),
      .event_valid_o     (event_valid_o),
      .event_ready_i     (event_ready_i),
      .event_o           (event_o),
      .count_o           (fifo_count)
  );

  // WHEEL
  if (HasWheel) begin : gen_wheel
    logic push_valid;
    logic [NodeWidth:0] push_record;
    stamp_t push_due;

    tu_shaper_arm #(
        .RecordWidth(NodeWidth + 1)
    ) u_arm (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .arm_valid_i    (arm),
        .arm_record_i   ({arm_cir, op5.node}),
        .arm_stamp_i    (op5.now),
        .arm_retry_i    (arm_retry),
        .arm_now_i      (arm_now),
        .arm_exponent_i (arm_cir ? config_q.cir.exponent : config_q.pir.exponent),
        .arm_recip_i    (arm_cir ? config_q.cir_recip : config_q.pir_recip),
        .arm_shortfall_i(arm_shortfall),
        .push_valid_o   (push_valid),
        .push_record_o  (push_record),
        .push_due_o     (push_due)
    );

    tu_shaper_wheel #(
        .Entries(Entries)
    ) u_wheel (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .now_i        (now_i),
        .push_valid_i (push_valid),
        .push_record_i(push_record),
        .push_due_i   (push_due),
        .pop_valid_o  (wheel_pop_valid),
        .pop_record_o (wheel_pop_record),
        .pop_ready_i  (wheel_issue)
    );
  end else begin : gen_no_wheel
    assign wheel_pop_valid  = 1'b0;
    assign wheel_pop_record = '0;
  end

  // Commit records are checked against the pipeline by an assertion only, the
  // FIFO has room by construction, and a level without a wheel arms nothing.
  logic unused;
  assign unused = ^{commit_node_i, op5, arm, arm_cir, arm_retry, arm_now, arm_shortfall};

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

  // No decision is sent through a node whose PIR bucket is not positive, so a
  // bucket is overdrawn by at most one packet.
  bucket_t pir_before_charge;
  assign pir_before_charge = pir_next + ((op5.charge > 0) ? bucket_t'(op5.charge) <<< FractionBits : '0);

  no_send_without_pir :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_charge |-> pir_before_charge > 0);


  no_decision_during_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done_q |-> !dec_valid_i && !table_valid_i);

  one_table_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_valid_i |-> !table_pending_q && !block_q);

  if (HasWheel) begin : gen_wheel_assertions
    // A wheel visit or refresh returns every waiting node whose bucket is positive.
    visit_returns_positive :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        e5_write && op5.kind inside {OpExamPir, OpTable} && pir_wait |-> !pir_positive);

    wait_is_armed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) e5_write && pir_wait |-> pir_linked);
  end
`endif

endmodule

// Shaper control: step count, tick scale, table commands and the event channel of the levels.
module tu_shaper_control
  import tu_pkg::*;
#(
    parameter tu_cfg_t Cfg = TuProductCfg,
    parameter type commit_t = tu_pkg::commit_t,
    parameter type shaper_event_t = tu_pkg::shaper_event_t,
    parameter type table_req_t = tu_pkg::table_req_t,
    parameter type table_rsp_t = tu_pkg::table_rsp_t,
    localparam int unsigned SubscriberNodeWidth = width_of(Cfg.NumSubscribers),
    localparam int unsigned GroupNodeWidth = width_of(Cfg.NumGroups),
    localparam int unsigned PortNodeWidth = width_of(Cfg.NumPorts)
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     phase_i,
    output logic     init_done_o,
    input  control_t control_i,

    // TABLE
    input  logic       table_req_valid_i,
    input  table_req_t table_req_i,
    output logic       table_rsp_valid_o,
    output table_rsp_t table_rsp_o,

    // DECISIONS
    input  logic    commit_valid_i,
    input  commit_t commit_i,
    output logic    port_ok_o,

    // EVENTS
    output logic          event_valid_o,
    output shaper_event_t event_o,
    input  logic          event_ready_i,

    // ALL LEVELS
    output logic                                 level_phase_o,
    output logic           [ShaperTimeWidth-1:0] now_o,
    output logic                                 charge_valid_o,
    output logic                                 table_write_o,
    output shaper_config_t                       table_config_o,

    // SUBSCRIBER LEVEL
    input  logic                                    subscriber_init_done_i,
    input  logic                                    subscriber_hold_i,
    output logic                                    subscriber_table_valid_o,
    output logic          [SubscriberNodeWidth-1:0] subscriber_table_node_o,
    input  logic                                    subscriber_table_done_i,
    input  shaper_entry_t                           subscriber_table_entry_i,
    input  logic                                    subscriber_event_valid_i,
    input  shaper_event_t                           subscriber_event_i,
    output logic                                    subscriber_event_ready_o,

    // GROUP LEVEL
    input  logic                               group_init_done_i,
    input  logic                               group_hold_i,
    output logic                               group_table_valid_o,
    output logic          [GroupNodeWidth-1:0] group_table_node_o,
    input  logic                               group_table_done_i,
    input  shaper_entry_t                      group_table_entry_i,
    input  logic                               group_event_valid_i,
    input  shaper_event_t                      group_event_i,
    output logic                               group_event_ready_o,

    // PORT LEVEL
    input  logic                              port_init_done_i,
    input  logic                              port_ok_i,
    input  logic                              port_hold_i,
    output logic                              port_table_valid_o,
    output logic          [PortNodeWidth-1:0] port_table_node_o,
    input  logic                              port_table_done_i,
    input  shaper_entry_t                     port_table_entry_i
);

  localparam int unsigned MinTick = 8;
  localparam int unsigned NumShapers = Cfg.NumSubscribers + Cfg.NumGroups + Cfg.NumPorts;
  localparam int unsigned MinBurst = 1500;
  localparam int unsigned MaxBurst = 1 << 20;
  localparam int unsigned ScaleLog2 = 27;  // S = floor(2^27 / TICK)
  localparam int unsigned RecipLog2 = 31;  // floor(2^31 / Ms)
  // Rate limits in 2^-32 B per tick for each cycle of the tick: 64 kb/s less 0.05%
  // and 100 Gb/s plus 0.05%, at 400 MHz.
  localparam logic [36:0] MinRatePerTick = 37'd85856;
  localparam logic [36:0] MaxRatePerTick = 37'd134284836864;

  typedef logic [ShaperTimeWidth-1:0] stamp_t;

  // LEVEL PHASE
  // The levels take their phase from this copy, so that their runs see it leave a flop
  // of the control run. The copy loads !phase_i and leaves reset at 0 as the phase flop
  // does, so it equals phase_i in every cycle.
  logic level_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_phase_q <= 1'b0;
    end else begin
      level_phase_q <= !phase_i;
    end
  end

  assign level_phase_o = level_phase_q;

  // STEP COUNT
  // The count runs three cycles ahead of the cycle of a read, so every op carries the
  // step of its E3, which for a decision is the cycle of its check.
  localparam int unsigned CycleWidth = $clog2(ShaperStepCycles);
  localparam logic [CycleWidth-1:0] AheadCycles = CycleWidth'(3);

  logic [CycleWidth-1:0] cycle_q;
  stamp_t now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= AheadCycles;
      now_q   <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (cycle_q == '1) now_q <= now_q + 1'b1;
    end
  end

  assign now_o = now_q;

  // TICK SCALE
  // A command waits while S of a new TICK is being divided.
  logic [TickWidth-1:0] tick_length;
  logic [TickWidth-1:0] scale_tick_q;
  logic scale_start;
  logic scale_busy;
  logic scale_done;
  logic [ShaperScaleWidth-1:0] scale;
  logic [ShaperScaleWidth-1:0] scale_q;
  logic scale_ready;
  logic [TickWidth+36:0] rate_min_q;
  logic [TickWidth+36:0] rate_max_q;

  assign tick_length = (32'(control_i.tick) < MinTick) ? TickWidth'(MinTick) : control_i.tick;
  assign scale_start = !scale_busy && !scale_done && scale_tick_q != tick_length;
  assign scale_ready = !scale_busy && !scale_done && scale_tick_q == tick_length;

  tu_shaper_recip #(
      .DivisorWidth (TickWidth),
      .QuotientWidth(ShaperScaleWidth),
      .DividendLog2 (ScaleLog2)
  ) u_scale (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (scale_start),
      .divisor_i (tick_length),
      .busy_o    (scale_busy),
      .done_o    (scale_done),
      .quotient_o(scale)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_tick_q <= '0;
      scale_q <= '0;
      rate_min_q <= '0;
      rate_max_q <= '0;
    end else begin
      if (scale_start) scale_tick_q <= tick_length;
      if (scale_done) scale_q <= scale;
      rate_min_q <= (TickWidth + 37)'(tick_length) * (TickWidth + 37)'(MinRatePerTick);
      rate_max_q <= (TickWidth + 37)'(tick_length) * (TickWidth + 37)'(MaxRatePerTick);
    end
  end

  // TABLE COMMANDS
  typedef enum logic [2:0] {
    TableIdle,
    TableCheck,
    TableRate,
    TableRecip,
    TableApply,
    TableWait,
    TableAnswer
  } table_state_e;

  table_state_e table_state_q;
  table_req_t request_q;
  level_e request_level_q;
  logic [TableIndexWidth-1:0] request_node_q;
  table_status_e status_q;
  shaper_entry_t entry_q;
  shaper_entry_t request_entry;
  shaper_config_t config_q;
  logic entry_valid;
  logic index_valid;
  logic rate_start;
  logic cir_rate_done;
  logic pir_rate_done;
  shaper_step_t cir_step;
  shaper_step_t pir_step;
  logic cir_recip_start;
  logic pir_recip_start;
  logic cir_recip_done;
  logic pir_recip_done;
  logic cir_recip_busy;
  logic pir_recip_busy;
  logic cir_recip_seen_q;
  logic pir_recip_seen_q;
  logic [ShaperStepRecipWidth-1:0] cir_recip;
  logic [ShaperStepRecipWidth-1:0] pir_recip;

  // A rate of zero is the open setting.
  function automatic logic rate_valid(shaper_rate_t rate, logic [TickWidth+36:0] low,
                                      logic [TickWidth+36:0] high);
    logic [TickWidth+36:0] value;
    value = (TickWidth + 37)'(rate.mantissa) << (6'(rate.exponent) + 6'(ShaperRateShift));
    return rate == '0 || (rate.mantissa[ShaperMantissaWidth-1] && value >= low && value <= high);
  endfunction

  function automatic logic burst_valid(logic [ShaperBurstWidth-1:0] burst);
    return 32'(burst) >= MinBurst && 32'(burst) <= MaxBurst;
  endfunction

  assign request_entry = shaper_entry_t'(request_q.data);
  assign index_valid = 32'(request_q.index) < NumShapers;
  assign entry_valid = rate_valid(
      request_entry.cir, rate_min_q, rate_max_q
  ) && rate_valid(
      request_entry.pir, rate_min_q, rate_max_q
  ) && burst_valid(
      request_entry.cbs
  ) && burst_valid(
      request_entry.pbs
  );

  assign rate_start = table_state_q == TableCheck && scale_ready && request_q.write
      && !request_q.check && index_valid && entry_valid;
  assign cir_recip_start = table_state_q == TableRate && cir_rate_done && cir_step.mantissa != '0;
  assign pir_recip_start = table_state_q == TableRate && pir_rate_done && pir_step.mantissa != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_state_q <= TableIdle;
      request_q <= '0;
      request_level_q <= LevelSubscriber;
      request_node_q <= '0;
      status_q <= TableOk;
      entry_q <= '0;
      config_q <= '0;
      cir_recip_seen_q <= 1'b0;
      pir_recip_seen_q <= 1'b0;
    end else begin
      unique case (table_state_q)
        TableIdle: begin
          if (table_req_valid_i && table_req_i.table_id == TableShaper) begin
            request_q <= table_req_i;
            table_state_q <= TableCheck;
          end
        end
        TableCheck: begin
          status_q <= TableOk;
          entry_q <= '0;
          config_q <= '0;
          config_q.cir <= request_entry.cir;
          config_q.pir <= request_entry.pir;
          config_q.cbs <= request_entry.cbs;
          config_q.pbs <= request_entry.pbs;
          if (32'(request_q.index) < Cfg.NumSubscribers) begin
            request_level_q <= LevelSubscriber;
            request_node_q  <= request_q.index;
          end else if (32'(request_q.index) < Cfg.NumSubscribers + Cfg.NumGroups) begin
            request_level_q <= LevelGroup;
            request_node_q  <= request_q.index - TableIndexWidth'(Cfg.NumSubscribers);
          end else begin
            request_level_q <= LevelPort;
            request_node_q  <= request_q.index - TableIndexWidth'(Cfg.NumSubscribers + Cfg.NumGroups);
          end
          if (!index_valid) begin
            status_q <= TableBadIndex;
            table_state_q <= TableAnswer;
          end else if (request_q.write && !entry_valid) begin
            status_q <= TableBadValue;
            table_state_q <= TableAnswer;
          end else if (request_q.write && request_q.check) begin
            table_state_q <= TableAnswer;
          end else if (!request_q.write) begin
            table_state_q <= TableApply;
          end else if (scale_ready) begin
            table_state_q <= TableRate;
          end
        end
        TableRate: begin
          cir_recip_seen_q <= cir_step.mantissa == '0;
          pir_recip_seen_q <= pir_step.mantissa == '0;
          if (pir_rate_done) begin
            config_q.cir_step <= cir_step;
            config_q.pir_step <= pir_step;
            table_state_q <= TableRecip;
          end
        end
        TableRecip: begin
          if (cir_recip_done) begin
            config_q.cir_recip <= cir_recip;
            cir_recip_seen_q   <= 1'b1;
          end
          if (pir_recip_done) begin
            config_q.pir_recip <= pir_recip;
            pir_recip_seen_q   <= 1'b1;
          end
          if (cir_recip_seen_q && pir_recip_seen_q) table_state_q <= TableApply;
        end
        TableApply: table_state_q <= TableWait;
        TableWait: begin
          if (subscriber_table_done_i || group_table_done_i || port_table_done_i) begin
            entry_q <= subscriber_table_done_i ? subscriber_table_entry_i
                : group_table_done_i ? group_table_entry_i : port_table_entry_i;
            table_state_q <= TableAnswer;
          end
        end
        TableAnswer: table_state_q <= TableIdle;
        default: table_state_q <= TableIdle;
      endcase
    end
  end

  assign subscriber_table_valid_o = table_state_q == TableApply && request_level_q == LevelSubscriber;
  assign group_table_valid_o = table_state_q == TableApply && request_level_q == LevelGroup;
  assign port_table_valid_o = table_state_q == TableApply && request_level_q == LevelPort;
  assign table_write_o = request_q.write;
  assign subscriber_table_node_o = SubscriberNodeWidth'(request_node_q);
  assign group_table_node_o = GroupNodeWidth'(request_node_q);
  assign port_table_node_o = PortNodeWidth'(request_node_q);
  assign table_config_o = config_q;

  assign table_rsp_valid_o = table_state_q == TableAnswer;
  always_comb begin
    table_rsp_o = '0;
    table_rsp_o.status = status_q;
    table_rsp_o.data = TableDataWidth'(entry_q);
  end

  tu_shaper_rate u_cir_rate (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(rate_start),
      .rate_i (request_entry.cir),
      .scale_i(scale_q),
      .done_o (cir_rate_done),
      .step_o (cir_step)
  );

  tu_shaper_rate u_pir_rate (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(rate_start),
      .rate_i (request_entry.pir),
      .scale_i(scale_q),
      .done_o (pir_rate_done),
      .step_o (pir_step)
  );

  tu_shaper_recip #(
      .DivisorWidth (ShaperStepMantissaWidth),
      .QuotientWidth(ShaperStepRecipWidth),
      .DividendLog2 (RecipLog2)
  ) u_cir_recip (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (cir_recip_start),
      .divisor_i (cir_step.mantissa),
      .busy_o    (cir_recip_busy),
      .done_o    (cir_recip_done),
      .quotient_o(cir_recip)
  );

  tu_shaper_recip #(
      .DivisorWidth (ShaperStepMantissaWidth),
      .QuotientWidth(ShaperStepRecipWidth),
      .DividendLog2 (RecipLog2)
  ) u_pir_recip (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (pir_recip_start),
      .divisor_i (pir_step.mantissa),
      .busy_o    (pir_recip_busy),
      .done_o    (pir_recip_done),
      .quotient_o(pir_recip)
  );

  // CHARGE, INIT AND PORT RESULT
  assign charge_valid_o = commit_valid_i && commit_i.kind == DecSend;
  assign init_done_o = subscriber_init_done_i && group_init_done_i && port_init_done_i;

  // A decision through a node held by a table command fails at port level.
  assign port_ok_o = port_ok_i && !subscriber_hold_i && !group_hold_i && !port_hold_i;

  // EVENT CHANNEL
  // The two levels take turns when both have an event waiting, and an offered
  // event is held until it is taken.
  logic group_turn_q;
  logic held_q;
  logic held_group_q;
  logic pick_group;

  assign pick_group = held_q ? held_group_q
                             : group_event_valid_i && (!subscriber_event_valid_i || group_turn_q);
  assign event_valid_o = subscriber_event_valid_i || group_event_valid_i;
  assign event_o = pick_group ? group_event_i : subscriber_event_i;
  assign subscriber_event_ready_o = event_ready_i && !pick_group;
  assign group_event_ready_o = event_ready_i && pick_group;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_turn_q <= 1'b0;
      held_q <= 1'b0;
      held_group_q <= 1'b0;
    end else begin
      held_q <= event_valid_o && !event_ready_i;
      held_group_q <= pick_group;
      if (event_valid_o && event_ready_i) group_turn_q <= !pick_group;
    end
  end

  // The read-only entry fields, the high index bits of a node, and the rest of the
  // control register and the commit play no part here.
  logic unused;
  assign unused = ^{cir_recip_busy, pir_recip_busy, request_q.clear, request_q.table_id, control_i,
                    commit_i, request_entry, request_node_q};

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  level_phase_follows_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_phase_q == phase_i);

  event_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_o && !event_ready_i |=> event_valid_o && $stable(
      event_o
  ));

  offer_from_a_valid_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_o |-> (pick_group ? group_event_valid_i : subscriber_event_valid_i));

  subscriber_holds_its_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      subscriber_event_valid_i && !subscriber_event_ready_o |=> subscriber_event_valid_i
      && $stable(
      subscriber_event_i
  ));

  group_holds_its_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_event_valid_i && !group_event_ready_o |=> group_event_valid_i && $stable(
      group_event_i
  ));

  one_table_level_answers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {subscriber_table_done_i, group_table_done_i, port_table_done_i}
  ));

  commands_use_settled_scale :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rate_start |-> scale_ready);
`endif

endmodule

// Descriptor intake, metering stage, admission and drop reasons.
module tu_admit
  import tu_pkg::*;
#(
    parameter tu_cfg_t Cfg = TuProductCfg,
    parameter type axis_desc_t = tu_pkg::axis_desc_t,
    parameter type record_t = tu_pkg::enq_record_t,
    parameter type qm_enq_t = tu_pkg::qm_enq_t,
    parameter type discard_t = tu_pkg::discard_t,
    parameter type release_t = tu_pkg::release_t,
    parameter type meter_req_t = tu_pkg::meter_req_t,
    parameter type meter_rsp_t = tu_pkg::meter_rsp_t,
    parameter type stat_event_t = tu_pkg::stat_event_t,
    parameter type table_req_t = tu_pkg::table_req_t,
    parameter type table_rsp_t = tu_pkg::table_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     phase_i,
    input  logic     start_i,
    output logic     init_done_o,
    input  control_t control_i,
    input  logic     activation_hold_i, // skip one intake slot, phase 0

    // AXI4-STREAM INTAKE
    input  logic         s_axis_tvalid_i,
    output logic         s_axis_tready_o,
    input  logic [127:0] s_axis_tdata_i,

    // TABLE ACCESS
    input  logic       table_req_valid_i,
    input  table_req_t table_req_i,
    output logic       table_rsp_valid_o,
    output table_rsp_t table_rsp_o,

    // TREE MAP
    output logic        map_req_valid_o,
    output subscriber_t map_req_o,
    input  group_t      map_group_i,
    input  port_t       map_port_i,

    // METER
    output logic       meter_req_valid_o,
    output meter_req_t meter_req_o,
    input  logic       meter_rsp_valid_i,
    input  meter_rsp_t meter_rsp_i,

    // QUEUE MANAGER, STATISTICS AND DISCARDS
    output logic        enq_valid_o,
    output qm_enq_t     enq_o,
    output logic        discard_valid_o,
    output discard_t    discard_o,
    output logic        stat_valid_o,
    output stat_event_t stat_o,
    input  logic        release_valid_i,
    input  release_t    release_i
);

  localparam int unsigned NumSubscribers = Cfg.NumSubscribers;
  localparam int unsigned NumClasses = Cfg.NumClasses;
  localparam int unsigned ProfileDepth = NumSubscribers * ClassSlots;
  localparam int unsigned ProfileAddrWidth = width_of(ProfileDepth);
  localparam int unsigned ProfileWidth = $bits(queue_profile_t);

  typedef logic [ProfileAddrWidth-1:0] profile_addr_t;

  localparam queue_profile_t ProfileReset = '{enable: 1'b1, default: '0};

  // FUNCTIONS
  // Queue numbers on the wire are 16 bits, and only configured subscribers and classes exist.
  function automatic logic queue_exists(logic [WireQueueWidth-1:0] queue);
    return queue < WireQueueWidth'(1 << QueueWidth) &&
        32'(queue[QueueWidth-1:ClassWidth]) < NumSubscribers &&
        32'(queue[ClassWidth-1:0]) < NumClasses;
  endfunction

  function automatic color_e precedence_color(logic [1:0] precedence);
    case (precedence)
      2'd0: return ColorGreen;
      2'd1: return ColorYellow;
      default: return ColorRed;
    endcase
  endfunction

  logic phase0;
  logic phase1;

  assign phase0 = !phase_i;
  assign phase1 = phase_i;

  // INITIALIZATION
  logic          init_valid;
  profile_addr_t init_addr;
  logic          init_done;
  logic          check_init_done;

  tu_init_sweep #(
      .Entries(ProfileDepth)
  ) u_init (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_o(init_valid),
      .addr_o (init_addr),
      .done_o (init_done)
  );

  assign init_done_o = init_done && check_init_done;

  // INTAKE FIFO
  logic                                         intake_open;
  logic                                         fifo_ready;
  logic       [$clog2(Cfg.InFifoDepth + 1)-1:0] fifo_count;
  logic                                         beat_valid;
  logic                                         beat_take;
  axis_desc_t                                   beat;

  assign intake_open = start_i && control_i.enqueue_enable;
  assign s_axis_tready_o = fifo_ready && intake_open;

  tu_fifo #(
      .Depth (Cfg.InFifoDepth),
      .data_t(axis_desc_t)
  ) u_intake (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(s_axis_tvalid_i && intake_open),
      .push_ready_o(fifo_ready),
      .push_data_i (axis_desc_t'(s_axis_tdata_i)),
      .pop_valid_o (beat_valid),
      .pop_ready_i (beat_take),
      .pop_data_o  (beat),
      .count_o     (fifo_count)
  );

  // DECLARATIONS
  logic           beat_good;
  logic           e1_valid_q;
  axis_desc_t     e1_beat_q;
  logic           e1_good_q;
  queue_profile_t profile_rdata;
  record_t        e1_record;

  logic           e2_valid_q;
  record_t        e2_q;
  logic           e2_metered;
  record_t        e2_record;

  logic           e3_valid_q;
  record_t        e3_q;
  logic           e3_metered_q;

  logic           e4_valid_q;
  record_t        e4_q;
  logic           e4_metered_q;
  record_t        e4_record;
  color_e         e4_color;
  drop_reason_e   check_reason;

  logic           e5_valid_q;
  record_t        e5_q;
  logic           e6_valid_q;
  record_t        e6_q;

  logic           table_pending_q;
  table_req_t     table_q;
  logic           table_index_ok;
  logic           table_value_ok;
  logic           table_apply;
  queue_profile_t table_profile;
  logic           table_serve;
  logic           table_read_q;
  logic           table_rsp_q;
  table_rsp_t     table_rsp_data_q;
  logic           check_table_rsp_valid;
  table_rsp_t     check_table_rsp;

  logic           profile_re;
  profile_addr_t  profile_raddr;
  logic           profile_we;
  profile_addr_t  profile_waddr;
  queue_profile_t profile_wdata;

  // E1 INTAKE
  // One beat leaves the FIFO in phase 0, none while a shadow batch holds intake or the node
  // scheduler asks for a gap in its activations. The profile is read then and arrives in
  // phase 1.
  assign beat_take = phase0 && beat_valid && !control_i.batch_hold && !activation_hold_i;
  assign beat_good = queue_exists(
      beat.queue
  ) && beat.length != '0 && 32'(beat.length) <= Cfg.MaxPacketBytes;

  assign map_req_valid_o = beat_take && queue_exists(beat.queue);
  assign map_req_o = beat.queue[QueueWidth-1:ClassWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
    end else if (phase0) begin
      e1_valid_q <= beat_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      e1_beat_q <= beat;
      e1_good_q <= beat_good;
    end
  end

  always_comb begin
    e1_record = '0;
    e1_record.handle = e1_beat_q.handle;
    e1_record.length = e1_beat_q.length;
    e1_record.queue = e1_beat_q.queue;
    e1_record.color = precedence_color(e1_beat_q.precedence);
    e1_record.profile = profile_rdata;
    e1_record.reason = e1_good_q ? DropNone : DropBadFormat;
  end

  // E2 METER
  // The tree map answers from phase 0 and the meter two slots later, in phase 1 of E4. A
  // descriptor that is already dropped is not metered, so it never charges a bucket.
  assign e2_metered = e2_valid_q && e2_q.reason == DropNone && e2_q.profile.enable &&
      e2_q.profile.meter_enable;
  assign meter_req_valid_o = phase0 && e2_metered;
  assign meter_req_o = '{
          meter: e2_q.profile.meter,
          length: length_t'(e2_q.length),
          color: e2_q.color
      };

  always_comb begin
    e2_record = e2_q;
    e2_record.group = map_group_i;
    e2_record.port = queue_exists(e2_q.queue) ? map_port_i : '0;
    if (e2_q.reason == DropNone && !e2_q.profile.enable) begin
      e2_record.reason = DropQueueOff;
    end
  end

  // E4 ADMISSION
  // The meter's color and police flag arrive in phase 1, together with the checks of
  // reasons 4 to 9.
  assign e4_color = e4_metered_q ? meter_rsp_i.color : e4_q.color;

  always_comb begin
    e4_record = e4_q;
    e4_record.color = e4_color;
    if (e4_q.reason == DropNone) begin
      if (e4_metered_q && meter_rsp_i.police) begin
        e4_record.reason = DropPoliced;
      end else begin
        e4_record.reason = check_reason;
      end
    end
  end

  tu_admit_check #(
      .Cfg(Cfg),
      .release_t(release_t),
      .table_req_t(table_req_t),
      .table_rsp_t(table_rsp_t)
  ) u_check (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .phase_i               (phase_i),
      .init_done_o           (check_init_done),
      .table_req_valid_i     (table_req_valid_i),
      .table_req_i           (table_req_i),
      .table_rsp_valid_o     (check_table_rsp_valid),
      .table_rsp_o           (check_table_rsp),
      .step_i                (beat_take),
      .e2_threshold_profile_i(e2_q.profile.threshold_profile),
      .e2_wred_profile_i     (e2_q.profile.wred_profile),
      .e2_port_i             (e2_record.port),
      .e3_read_i             (e3_valid_q && e3_q.reason == DropNone),
      .e3_queue_i            (queue_t'(e3_q.queue)),
      .e4_valid_i            (e4_valid_q && e4_q.reason == DropNone),
      .e4_policed_i          (e4_metered_q && meter_rsp_i.police),
      .e4_queue_i            (queue_t'(e4_q.queue)),
      .e4_port_i             (e4_q.port),
      .e4_length_i           (length_t'(e4_q.length)),
      .e4_color_i            (e4_color),
      .e4_reason_o           (check_reason),
      .release_valid_i       (release_valid_i),
      .release_i             (release_i)
  );

  // STAGE REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_q   <= 1'b0;
      e3_valid_q   <= 1'b0;
      e4_valid_q   <= 1'b0;
      e5_valid_q   <= 1'b0;
      e6_valid_q   <= 1'b0;
      e3_metered_q <= 1'b0;
      e4_metered_q <= 1'b0;
    end else if (phase1) begin
      e2_valid_q   <= e1_valid_q;
      e3_valid_q   <= e2_valid_q;
      e4_valid_q   <= e3_valid_q;
      e5_valid_q   <= e4_valid_q;
      e6_valid_q   <= e5_valid_q;
      e3_metered_q <= e2_metered;
      e4_metered_q <= e3_metered_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (phase1) begin
      e2_q <= e1_record;
      e3_q <= e2_record;
      e4_q <= e3_q;
      e5_q <= e4_record;
      e6_q <= e5_q;
    end
  end

  // E5 AND E6 OUTPUTS
  assign enq_valid_o = phase0 && e5_valid_q && e5_q.reason == DropNone;
  assign enq_o = '{
          handle: e5_q.handle,
          length: length_t'(e5_q.length),
          queue: queue_t'(e5_q.queue),
          color: e5_q.color,
          port: e5_q.port
      };

  assign stat_valid_o = phase0 && e6_valid_q;
  assign stat_o = '{
          kind: (e6_q.reason == DropNone) ? StatEnqueue : StatDrop,
          queue_valid: queue_exists(e6_q.queue),
          queue: queue_t'(e6_q.queue),
          length: e6_q.length,
          reason: e6_q.reason
      };

  assign discard_valid_o = phase0 && e6_valid_q && e6_q.reason != DropNone;
  assign discard_o = '{
          handle: e6_q.handle,
          length: e6_q.length,
          queue: e6_q.queue,
          color: e6_q.color,
          port: e6_q.port,
          reason: e6_q.reason
      };

  // PROFILE TABLE
  // Requests are served in phase 1, when intake leaves the read port free, and answered in the
  // next cycle. A write lands in one RAM write, so intake sees the old or the new entry.
  // A check is answered as the write would be and writes nothing.
  assign table_index_ok = queue_exists(WireQueueWidth'(table_q.index));
  assign table_profile = queue_profile_t'(table_q.data[ProfileWidth-1:0]);
  assign table_value_ok = !table_q.write || (32'(table_profile.meter) < Cfg.NumMeters
      && 32'(table_profile.threshold_profile) < Cfg.NumThresholdProfiles
      && 32'(table_profile.wred_profile) < Cfg.NumWredProfiles);
  assign table_serve = phase1 && table_pending_q && init_done;
  assign table_apply = table_serve && table_index_ok && table_value_ok && table_q.write
      && !table_q.check;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_pending_q <= 1'b0;
      table_read_q <= 1'b0;
      table_rsp_q <= 1'b0;
    end else begin
      if (table_req_valid_i && table_req_i.table_id == TableQueueProfile) begin
        table_pending_q <= 1'b1;
      end else if (table_serve) begin
        table_pending_q <= 1'b0;
      end
      table_read_q <= table_serve && table_index_ok && !table_q.write;
      table_rsp_q  <= table_serve;
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_req_valid_i && table_req_i.table_id == TableQueueProfile) begin
      table_q <= table_req_i;
    end
    if (table_serve) begin
      table_rsp_data_q.status <= !table_index_ok ? TableBadIndex
                               : !table_value_ok ? TableBadValue : TableOk;
      table_rsp_data_q.data <= table_q.write ? table_q.data : '0;
    end
  end

  // The profile table and the threshold and WRED tables never answer in one cycle, as
  // the configuration unit sends one request at a time.
  assign table_rsp_valid_o = table_rsp_q || check_table_rsp_valid;
  always_comb begin
    table_rsp_o = table_rsp_data_q;
    if (table_read_q) begin
      table_rsp_o.data = TableDataWidth'(profile_rdata);
    end
    if (check_table_rsp_valid) begin
      table_rsp_o = check_table_rsp;
    end
  end

  // PROFILE RAM
  assign profile_re = beat_take || (table_serve && table_index_ok && !table_q.write);
  assign profile_raddr = phase0 ? profile_addr_t'(beat.queue) : profile_addr_t'(table_q.index);
  assign profile_we = init_valid || table_apply;
  assign profile_waddr = init_valid ? init_addr : profile_addr_t'(table_q.index);
  assign profile_wdata = init_valid ? ProfileReset : table_profile;

  tu_ram_1r1w #(
      .Depth(ProfileDepth),
      .Width(ProfileWidth)
  ) u_profile_ram (
      .clk_i  (clk_i),
      .re_i   (profile_re),
      .raddr_i(profile_raddr),
      .rdata_o(profile_rdata),
      .we_i   (profile_we),
      .waddr_i(profile_waddr),
      .wdata_i(profile_wdata),
      .wmask_i('1)
  );

  logic unused;
  assign unused = ^{
      control_i.overhead, control_i.dequeue_enable, control_i.tick, beat.reserved,
      e1_beat_q.reserved, table_q, e6_q, fifo_count
  };

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  no_intake_before_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !start_i |-> !s_axis_tready_o);

  enqueue_once_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enq_valid_o |=> !enq_valid_o);

  stat_once_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stat_valid_o |=> !stat_valid_o);

  map_request_in_phase0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) map_req_valid_o |-> phase0);

  table_request_one_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_req_valid_i && table_req_i.table_id == TableQueueProfile |->
      !table_pending_q && !table_rsp_q);

  table_response_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_serve |=> table_rsp_valid_o ##1 !table_rsp_valid_o);

  meter_answer_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase1 && e4_valid_q && e4_metered_q |-> meter_rsp_valid_i);

  no_table_write_during_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_valid |-> !table_serve);

  no_pop_under_batch_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) control_i.batch_hold |-> !beat_take);

  discard_has_reason :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      discard_valid_o |-> discard_o.reason != DropNone);

  // COVER POINTS
  c_no_descriptor :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      discard_valid_o && discard_o.reason == DropNoDescriptor);

  c_intake_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      start_i && s_axis_tvalid_i && !s_axis_tready_o);
`endif

endmodule

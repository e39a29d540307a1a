// Unit testbench of admission and the meter bank against a model of the interface specification.
module tb_admit;
  import tu_pkg::*;

  // A small build, so that the descriptor limit and the sweeps are quick to reach.
  localparam tu_cfg_t Cfg = '{
      NumQueues: 512,
      NumClasses: 8,
      NumSubscribers: 64,
      NumGroups: 16,
      NumPorts: 16,
      NumDescriptors: 256,
      NumMeters: 16,
      MaxPacketBytes: 9216,
      InFifoDepth: 4,
      NumThresholdProfiles: 16,
      NumWredProfiles: 16,
      BatchEntries: 8,
      ShaperWheelSlots: 4096,
      ShaperShortEntries: 32,
      ShaperEventDepth: 32
  };
  localparam int unsigned QueueCount = Cfg.NumSubscribers * ClassSlots;
  localparam int unsigned FractionBits = 20;
  localparam longint unsigned NoLimit = 64'h3FFF_FFFF;
  localparam int unsigned WatchdogCycles = 20_000_000;
  localparam longint unsigned ReleaseSeen = 7;  // a release is seen by a stat at least this many cycles later

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic phase = 1'b0;
  control_t control;
  logic admit_init_done;
  logic meter_init_done;
  logic s_axis_tvalid = 1'b0;
  logic s_axis_tready;
  logic [127:0] s_axis_tdata = '0;
  logic table_req_valid = 1'b0;
  table_req_t table_req = '0;
  logic admit_table_rsp_valid;
  table_rsp_t admit_table_rsp;
  logic meter_table_rsp_valid;
  table_rsp_t meter_table_rsp;
  logic map_req_valid;
  subscriber_t map_req;
  group_t map_group = '0;
  port_t map_port = '0;
  logic meter_req_valid;
  meter_req_t meter_req;
  logic meter_rsp_valid;
  meter_rsp_t meter_rsp;
  logic enq_valid;
  qm_enq_t enq;
  logic discard_valid;
  discard_t discard;
  logic stat_valid;
  stat_event_t stat;
  logic release_valid = 1'b0;
  release_t release_desc = '0;

  always #1.25 clk = ~clk;

  tu_meter #(
      .Cfg(Cfg),
      .meter_req_t(meter_req_t),
      .meter_rsp_t(meter_rsp_t),
      .table_req_t(table_req_t),
      .table_rsp_t(table_rsp_t)
  ) u_meter (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .phase_i          (phase),
      .init_done_o      (meter_init_done),
      .control_i        (control),
      .req_valid_i      (meter_req_valid),
      .req_i            (meter_req),
      .rsp_valid_o      (meter_rsp_valid),
      .rsp_o            (meter_rsp),
      .table_req_valid_i(table_req_valid),
      .table_req_i      (table_req),
      .table_rsp_valid_o(meter_table_rsp_valid),
      .table_rsp_o      (meter_table_rsp)
  );

  tu_admit #(
      .Cfg(Cfg),
      .axis_desc_t(axis_desc_t),
      .record_t(enq_record_t),
      .qm_enq_t(qm_enq_t),
      .discard_t(discard_t),
      .release_t(release_t),
      .meter_req_t(meter_req_t),
      .meter_rsp_t(meter_rsp_t),
      .stat_event_t(stat_event_t),
      .table_req_t(table_req_t),
      .table_rsp_t(table_rsp_t)
  ) u_admit (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .phase_i          (phase),
      .start_i          (admit_init_done && meter_init_done),
      .init_done_o      (admit_init_done),
      .control_i        (control),
      .activation_hold_i(1'b0),
      .s_axis_tvalid_i  (s_axis_tvalid),
      .s_axis_tready_o  (s_axis_tready),
      .s_axis_tdata_i   (s_axis_tdata),
      .table_req_valid_i(table_req_valid),
      .table_req_i      (table_req),
      .table_rsp_valid_o(admit_table_rsp_valid),
      .table_rsp_o      (admit_table_rsp),
      .map_req_valid_o  (map_req_valid),
      .map_req_o        (map_req),
      .map_group_i      (map_group),
      .map_port_i       (map_port),
      .meter_req_valid_o(meter_req_valid),
      .meter_req_o      (meter_req),
      .meter_rsp_valid_i(meter_rsp_valid),
      .meter_rsp_i      (meter_rsp),
      .enq_valid_o      (enq_valid),
      .enq_o            (enq),
      .discard_valid_o  (discard_valid),
      .discard_o        (discard),
      .stat_valid_o     (stat_valid),
      .stat_o           (stat),
      .release_valid_i  (release_valid),
      .release_i        (release_desc)
  );

  // MAP AND PHASE
  // The tree map answers from the phase 0 after the request until the phase 0 after the
  // next one, as the node scheduler does.
  function automatic int unsigned port_of(int unsigned queue);
    return (queue >> ClassWidth) % 4;
  endfunction

  logic map_pending;
  subscriber_t map_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= 1'b0;
      map_pending <= 1'b0;
    end else begin
      phase <= ~phase;
      map_pending <= map_req_valid;
      if (map_req_valid) begin
        map_request <= map_req;
      end
      if (map_pending) begin
        map_port  <= port_t'(port_of(32'(map_request) << ClassWidth));
        map_group <= group_t'(map_request);
      end
    end
  end

  // MODEL STATE
  typedef struct {
    int unsigned     handle;
    int unsigned     queue;
    longint unsigned length;
    int unsigned     precedence;
    bit              bad;
    bit              metered;
    int unsigned     meter;
    int unsigned     random;
    int              color;               // after metering, -1 until known
    bit              policed;
    bit              admitted_by_design;
  } beat_t;

  typedef struct {
    longint unsigned cir;
    longint unsigned pir;
    longint unsigned cbs;
    longint unsigned pbs;
    bit aware;
    bit police;
    longint unsigned tc;
    longint unsigned tp;
    longint unsigned last;
  } meter_model_t;

  typedef struct {
    longint unsigned cycle;
    int unsigned queue;
    int unsigned port;
    longint unsigned length;
  } release_rec_t;

  typedef struct {
    bit enable;
    bit meter_enable;
    int unsigned meter;
    int unsigned wred;
    int unsigned threshold;
  } profile_model_t;

  profile_model_t profiles[QueueCount];
  meter_model_t meters[Cfg.NumMeters];
  longint unsigned static_limit[16];
  int unsigned alpha[16];
  bit dynamic_on[16];
  longint unsigned port_limit[16];
  longint unsigned buffer_size;
  longint unsigned wred_min[16][3];
  longint unsigned wred_max[16][3];
  longint unsigned wred_span[16][3];
  int unsigned wred_weight[16];

  longint unsigned queue_bytes[QueueCount];
  longint unsigned average[QueueCount];
  longint unsigned port_bytes[16];
  longint unsigned buffer_bytes;
  int unsigned in_use;
  int unsigned random_state;
  longint unsigned tick;
  longint unsigned model_now;
  longint unsigned tick_count;

  beat_t beats[int unsigned];
  int unsigned accept_order[$];
  int unsigned meter_order[$];
  int unsigned admitted_list[$];
  release_rec_t pending_releases[$];
  int unsigned next_handle;

  longint unsigned cycle;
  int errors;
  int passed;
  string chosen_case;  // +CASE=<name> runs that case alone
  bit case_found;
  int failed;
  bit auto_release;
  int unsigned release_delay;

  // per-test tallies
  longint unsigned color_bytes[3];
  int unsigned reason_count[10];
  int unsigned wred_seen;
  real wred_expected;
  real wred_variance;
  int unsigned wred_drops;

  function automatic void error(string message);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void model_reset();
    for (int q = 0; q < QueueCount; q++) begin
      profiles[q] = '{enable: 1, meter_enable: 0, meter: 0, wred: 0, threshold: 0};
      queue_bytes[q] = 0;
      average[q] = 0;
    end
    for (int m = 0; m < Cfg.NumMeters; m++) begin
      meters[m] = '{
          cir: 2097152000,
          pir: 2097152000,
          cbs: 1 << 20,
          pbs: 1 << 20,
          aware: 0,
          police: 0,
          tc: 64'(1 << 20) << FractionBits,
          tp: 64'(1 << 20) << FractionBits,
          last: 0
      };
    end
    for (int p = 0; p < 16; p++) begin
      static_limit[p] = NoLimit;
      alpha[p] = 8;
      dynamic_on[p] = 0;
      port_limit[p] = NoLimit;
      port_bytes[p] = 0;
      wred_weight[p] = 0;
      for (int c = 0; c < 3; c++) begin
        wred_min[p][c]  = NoLimit;
        wred_max[p][c]  = NoLimit;
        wred_span[p][c] = 0;
      end
    end
    buffer_size = NoLimit;
    buffer_bytes = 0;
    in_use = 0;
    random_state = 32'hACE1;
    beats.delete();
    accept_order.delete();
    meter_order.delete();
    admitted_list.delete();
    pending_releases.delete();
  endfunction

  // RFC 2698 METER MODEL
  function automatic int meter_color(int unsigned index, longint unsigned now,
                                     longint unsigned length, int unsigned precedence,
                                     output bit policed);
    longint unsigned elapsed;
    longint unsigned bytes;
    int color;
    elapsed = now - meters[index].last;
    meters[index].last = now;
    meters[index].tc = refill(meters[index].tc, elapsed, meters[index].cir, meters[index].cbs);
    meters[index].tp = refill(meters[index].tp, elapsed, meters[index].pir, meters[index].pbs);
    bytes = longint'(length) << FractionBits;
    if (meters[index].tp < bytes || (meters[index].aware && precedence >= 2)) begin
      color = 2;
    end else if (meters[index].tc < bytes || (meters[index].aware && precedence == 1)) begin
      color = 1;
      meters[index].tp -= bytes;
    end else begin
      color = 0;
      meters[index].tp -= bytes;
      meters[index].tc -= bytes;
    end
    policed = color == 2 && meters[index].police;
    return color;
  endfunction

  function automatic longint unsigned refill(longint unsigned bucket, longint unsigned elapsed,
                                             longint unsigned rate, longint unsigned burst);
    longint unsigned cap;
    longint unsigned gain;
    cap  = burst << FractionBits;
    gain = (elapsed > (64'd1 << 30)) ? cap : elapsed * rate;
    return (bucket + gain > cap) ? cap : bucket + gain;
  endfunction

  // ADMISSION MODEL
  function automatic int admission(beat_t beat);
    int unsigned profile;
    int unsigned wprofile;
    int unsigned port;
    longint unsigned q;
    longint unsigned new_average;
    longint unsigned free;
    longint unsigned x;
    int color;
    int reason;
    if (beat.bad) return 1;
    if (!profiles[beat.queue].enable) return 2;
    if (beat.policed) return 3;
    profile = profiles[beat.queue].threshold;
    wprofile = profiles[beat.queue].wred;
    port = port_of(beat.queue);
    color = beat.color;
    q = queue_bytes[beat.queue];
    if (q == 0) begin
      new_average = 0;
    end else if (q >= average[beat.queue]) begin
      new_average = average[beat.queue] + ((q - average[beat.queue]) >> wred_weight[wprofile]);
    end else begin
      // floor of a negative quotient
      longint unsigned down;
      down = average[beat.queue] - q;
      new_average = average[beat.queue] -
          ((down + (64'd1 << wred_weight[wprofile]) - 1) >> wred_weight[wprofile]);
    end
    average[beat.queue] = new_average;
    free = (buffer_bytes > buffer_size) ? 0 : buffer_size - buffer_bytes;
    x = (longint'(beat.random) * wred_span[wprofile][color]) >> 16;
    reason = 0;
    if (in_use == Cfg.NumDescriptors) reason = 4;
    else if (buffer_bytes + beat.length > buffer_size) reason = 5;
    else if (port_bytes[port] + beat.length > port_limit[port]) reason = 6;
    else if (q + beat.length > static_limit[profile]) reason = 7;
    else if (dynamic_on[profile] && ((q + beat.length) << 8) > (free << alpha[profile])) reason = 8;
    else if (new_average >= wred_max[wprofile][color] ||
             (new_average > wred_min[wprofile][color] &&
              new_average - wred_min[wprofile][color] > x)) begin
      reason = 9;
    end
    if (reason == 0 || reason == 9) begin
      if (new_average > wred_min[wprofile][color] && new_average < wred_max[wprofile][color] &&
          wred_span[wprofile][color] != 0) begin
        real p;
        p = real'(new_average - wred_min[wprofile][color]) / real'(wred_span[wprofile][color]);
        if (p > 1.0) p = 1.0;
        wred_seen++;
        wred_expected += p;
        wred_variance += p * (1.0 - p);
        if (reason == 9) wred_drops++;
      end
    end
    if (reason == 0) begin
      queue_bytes[beat.queue] += beat.length;
      port_bytes[port] += beat.length;
      buffer_bytes += beat.length;
      in_use++;
    end
    return reason;
  endfunction

  function automatic void apply_releases(longint unsigned stat_cycle);
    while (pending_releases.size() != 0 && pending_releases[0].cycle + ReleaseSeen <= stat_cycle) begin
      release_rec_t rec;
      rec = pending_releases.pop_front();
      queue_bytes[rec.queue] -= rec.length;
      port_bytes[rec.port] -= rec.length;
      buffer_bytes -= rec.length;
      in_use--;
    end
  endfunction

  // MONITORS AND RELEASE DRIVER
  int unsigned release_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      model_now  = 0;
      tick_count = 0;
      release_valid <= 1'b0;
    end else begin
      // beats taken
      if (s_axis_tvalid && s_axis_tready) begin
        axis_desc_t taken;
        taken = axis_desc_t'(s_axis_tdata);
        beats[taken.handle].random = random_state;
        random_state = ((random_state << 1) & 32'hFFFF) |
            (((random_state >> 15) ^ (random_state >> 13) ^ (random_state >> 12) ^
              (random_state >> 10)) & 1);
        accept_order.push_back(taken.handle);
        if (beats[taken.handle].metered) meter_order.push_back(taken.handle);
      end

      // meter requests, colored by the model at the tick of the request
      if (meter_req_valid) begin
        if (meter_order.size() == 0) begin
          error("meter request without a metered beat");
        end else begin
          int unsigned handle;
          bit policed;
          handle = meter_order.pop_front();
          if (32'(meter_req.meter) != beats[handle].meter || 64'(meter_req.length) != beats[handle].length)
            error($sformatf(
                  "meter request %0d/%0d, expected %0d/%0d",
                  meter_req.meter,
                  meter_req.length,
                  beats[handle].meter,
                  beats[handle].length
                  ));
          beats[handle].color = meter_color(beats[handle].meter, model_now, beats[handle].length,
                                            beats[handle].precedence, policed);
          beats[handle].policed = policed;
        end
      end

      if (enq_valid) begin
        beats[enq.handle].admitted_by_design = 1'b1;
        admitted_list.push_back(enq.handle);
      end

      // every beat leaves one statistics event, in order
      if (stat_valid) begin
        if (accept_order.size() == 0) begin
          error("statistics event without a beat");
        end else begin
          int unsigned handle;
          int reason;
          handle = accept_order.pop_front();
          apply_releases(cycle);
          reason = admission(beats[handle]);
          reason_count[reason]++;
          if (reason == 0 || reason > 3) color_bytes[beats[handle].color] += beats[handle].length;
          if (int'(stat.reason) != reason)
            error($sformatf(
                  "beat %0d queue %0d length %0d: reason %0d, expected %0d",
                  handle,
                  beats[handle].queue,
                  beats[handle].length,
                  stat.reason,
                  reason
                  ));
          if ((reason == 0) != beats[handle].admitted_by_design)
            error($sformatf("beat %0d: enqueue output does not match reason %0d", handle, reason));
          if (reason != 0 && !(discard_valid && discard.handle == handle && int'(discard.color) ==
                               beats[handle].color && int'(discard.reason) == reason))
            error($sformatf("beat %0d: discard missing or wrong", handle));
        end
      end

      // releases, one per slot in phase 1, oldest admitted first
      release_valid <= 1'b0;
      if (release_wait != 0) release_wait--;
      if (auto_release && !phase && admitted_list.size() != 0 && release_wait == 0) begin
        int unsigned handle;
        handle = admitted_list.pop_front();
        release_valid <= 1'b1;
        release_desc <= '{
            queue: queue_t'(beats[handle].queue),
            port: port_t'(port_of(beats[handle].queue)),
            length: length_t'(beats[handle].length)
        };
        pending_releases.push_back('{cycle: cycle + 1, queue: beats[handle].queue,
                                   port: port_of(beats[handle].queue),
                                   length: beats[handle].length});
        release_wait = release_delay;
      end
      cycle <= cycle + 1;

      // the specification's tick: TICK cycles long, 0 counting as 1
      if (tick_count + 1 >= (control.tick == 0 ? 1 : longint'(control.tick))) begin
        model_now  = model_now + 1;
        tick_count = 0;
      end else begin
        tick_count = tick_count + 1;
      end
    end
  end

  // Enqueue colors are checked against the model once the meter answer is known.
  always @(posedge clk) begin
    if (rst_n && enq_valid && beats.exists(
            enq.handle
        ) && beats[enq.handle].color >= 0 && int'(enq.color) != beats[enq.handle].color) begin
      error($sformatf(
            "beat %0d enqueued %0d, expected color %0d",
            enq.handle,
            enq.color,
            beats[enq.handle].color
            ));
    end
  end

  // DRIVERS
  typedef struct {
    int unsigned queue;
    int unsigned length;
    int unsigned precedence;
  } send_t;

  send_t to_send[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      s_axis_tvalid <= 1'b0;
    end else if (!s_axis_tvalid || s_axis_tready) begin
      if (to_send.size() != 0) begin
        send_t next;
        axis_desc_t beat;
        next = to_send.pop_front();
        beat = '0;
        beat.handle = next_handle;
        beat.length = 16'(next.length);
        beat.queue = 16'(next.queue);
        beat.precedence = 2'(next.precedence);
        register_beat(next_handle, next.queue, next.length, next.precedence);
        next_handle++;
        s_axis_tdata  <= 128'(beat);
        s_axis_tvalid <= 1'b1;
      end else begin
        s_axis_tvalid <= 1'b0;
      end
    end
  end

  function automatic void register_beat(int unsigned handle, int unsigned queue,
                                        int unsigned length, int unsigned precedence);
    beat_t beat;
    beat.handle = handle;
    beat.queue = queue;
    beat.length = 64'(length);
    beat.precedence = precedence;
    beat.bad = length == 0 || length > 9216 || queue >= QueueCount;
    beat.metered = !beat.bad && profiles[queue].enable && profiles[queue].meter_enable;
    beat.meter = beat.bad ? 0 : profiles[queue].meter;
    beat.random = 0;
    beat.color = (precedence == 0) ? 0 : (precedence == 1 ? 1 : 2);
    beat.policed = 1'b0;
    beat.admitted_by_design = 1'b0;
    beats[handle] = beat;
  endfunction

  task automatic send(int unsigned queue, int unsigned length, int unsigned precedence = 0);
    to_send.push_back('{queue: queue, length: length, precedence: precedence});
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Wait until every beat sent has left admission and, with auto release, been released.
  task automatic drain();
    int unsigned guard;
    guard = 0;
    while ((to_send.size() != 0 || s_axis_tvalid || accept_order.size() != 0 ||
            (auto_release && admitted_list.size() != 0)) && guard < 2_000_000) begin
      @(posedge clk);
      guard++;
    end
    wait_cycles(16);
    apply_releases(cycle + 1000);
    if (guard >= 2_000_000) error("drain timed out");
  endtask

  // TABLE ACCESS
  task automatic table_access(table_e id, int unsigned index, logic write,
                              logic [TableDataWidth-1:0] data, output table_rsp_t response);
    int unsigned guard;
    @(posedge clk);
    table_req_valid <= 1'b1;
    table_req <= '{
        table_id: id,
        index: TableIndexWidth'(index),
        write: write,
        clear: 1'b0,
        check: 1'b0,
        data: data
    };
    @(posedge clk);
    table_req_valid <= 1'b0;
    guard = 0;
    while (!(admit_table_rsp_valid || meter_table_rsp_valid) && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 1000) error("table command never answered");
    response = admit_table_rsp_valid ? admit_table_rsp : meter_table_rsp;
  endtask

  task automatic write_profile(int unsigned queue, bit enable, bit meter_enable, int unsigned meter,
                               int unsigned wred, int unsigned threshold);
    table_rsp_t response;
    logic [TableDataWidth-1:0] data;
    data = '0;
    data[3:0] = 4'(threshold);
    data[7:4] = 4'(wred);
    data[19:8] = 12'(meter);
    data[20] = meter_enable;
    data[21] = enable;
    table_access(TableQueueProfile, queue, 1'b1, data, response);
    profiles[queue] = '{
        enable: enable,
        meter_enable: meter_enable,
        meter: meter,
        wred: wred,
        threshold: threshold
    };
  endtask

  task automatic write_meter(int unsigned index, longint unsigned cir, longint unsigned pir,
                             longint unsigned cbs, longint unsigned pbs, bit aware, bit police,
                             int expect_status = 0);
    table_rsp_t response;
    logic [TableDataWidth-1:0] data;
    data = '0;
    data[31:0] = 32'(cir);
    data[63:32] = 32'(pir);
    data[84:64] = 21'(cbs);
    data[88] = aware;
    data[89] = police;
    data[116:96] = 21'(pbs);
    table_access(TableMeter, index, 1'b1, data, response);
    if (int'(response.status) != expect_status)
      error($sformatf("meter write result %0d, expected %0d", response.status, expect_status));
    if (response.status == TableOk) begin
      // settle at the old rates, then take the new fields
      void'(meter_color_settle(index, model_now));
      meters[index].cir = cir;
      meters[index].pir = pir;
      meters[index].cbs = cbs;
      meters[index].pbs = pbs;
      meters[index].aware = aware;
      meters[index].police = police;
      table_access(TableMeter, index, 1'b0, '0, response);
      if (response.data != data) error("meter entry reads back wrong");
    end
  endtask

  function automatic int meter_color_settle(int unsigned index, longint unsigned now);
    longint unsigned elapsed;
    elapsed = now - meters[index].last;
    meters[index].last = now;
    meters[index].tc = refill(meters[index].tc, elapsed, meters[index].cir, meters[index].cbs);
    meters[index].tp = refill(meters[index].tp, elapsed, meters[index].pir, meters[index].pbs);
    return 0;
  endfunction

  task automatic write_threshold(int unsigned profile, longint unsigned limit,
                                 int unsigned exponent, bit dynamic);
    table_rsp_t response;
    logic [TableDataWidth-1:0] data;
    data = '0;
    data[29:0] = 30'(limit);
    data[35:32] = 4'(exponent);
    data[36] = dynamic;
    table_access(TableThreshold, profile, 1'b1, data, response);
    static_limit[profile] = limit;
    alpha[profile] = exponent;
    dynamic_on[profile] = dynamic;
    table_access(TableThreshold, profile, 1'b0, '0, response);
    if (response.data != data) error("threshold entry reads back wrong");
  endtask

  task automatic write_limit(int unsigned index, longint unsigned limit);
    table_rsp_t response;
    table_access(TableThreshold, index, 1'b1, TableDataWidth'(limit), response);
    if (index == 32) buffer_size = limit;
    else port_limit[index-16] = limit;
  endtask

  task automatic write_wred(int unsigned profile, int unsigned color, longint unsigned min,
                            longint unsigned max, longint unsigned span);
    table_rsp_t response;
    logic [TableDataWidth-1:0] data;
    data = '0;
    data[29:0] = 30'(min);
    data[61:32] = 30'(max);
    data[87:64] = 24'(span);
    table_access(TableWred, profile * 4 + color, 1'b1, data, response);
    wred_min[profile][color]  = min;
    wred_max[profile][color]  = max;
    wred_span[profile][color] = span;
    table_access(TableWred, profile * 4 + color, 1'b0, '0, response);
    if (response.data != data) error("WRED entry reads back wrong");
  endtask

  task automatic write_weight(int unsigned profile, int unsigned weight);
    table_rsp_t response;
    table_access(TableWred, profile * 4 + 3, 1'b1, TableDataWidth'(weight), response);
    wred_weight[profile] = weight;
  endtask

  // RESET
  task automatic reset_dut(int unsigned tick_cycles = 64);
    rst_n <= 1'b0;
    auto_release  = 1'b0;
    release_delay = 0;
    release_wait  = 0;
    to_send.delete();
    control = '{
        tick: TickWidth'(tick_cycles),
        batch_hold: 1'b0,
        overhead: 8'sd20,
        enqueue_enable: 1'b1,
        dequeue_enable: 1'b1
    };
    tick = 64'(tick_cycles);
    wait_cycles(3);
    model_reset();
    for (int c = 0; c < 3; c++) color_bytes[c] = 0;
    for (int r = 0; r < 10; r++) reason_count[r] = 0;
    wred_seen = 0;
    wred_expected = 0.0;
    wred_variance = 0.0;
    wred_drops = 0;
    @(negedge clk);
    rst_n <= 1'b1;
    while (!(admit_init_done && meter_init_done)) @(posedge clk);
  endtask

  // TESTS
  task automatic run(string name, int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  task automatic expect_count(string what, int unsigned value, int unsigned low, int unsigned high);
    if (value < low || value > high)
      error($sformatf("%s: %0d, expected %0d to %0d", what, value, low, high));
  endtask

  // Reasons 1 to 4 from the pins.
  task automatic test_early_reasons();
    int errors_before;
    errors_before = errors;
    reset_dut();
    write_profile(9, 1'b0, 1'b0, 0, 0, 0);
    write_meter(3, 64'd1 << 20, 64'd2 << 20, 1500, 1500, 1'b0, 1'b1);
    write_profile(10, 1'b1, 1'b1, 3, 0, 0);
    send(1, 0);
    send(1, 9217);
    send(1, 9216);
    send(QueueCount, 64);
    send(65535, 64);
    send(9, 100);
    send(10, 2000);
    send(10, 1000, 3);
    for (int i = 0; i < Cfg.NumDescriptors + 3; i++) send(20 + i % 8, 64);
    drain();
    expect_count("bad format", reason_count[1], 4, 4);
    expect_count("queue off", reason_count[2], 1, 1);
    expect_count("policed", reason_count[3], 1, 1);
    expect_count("no descriptor", reason_count[4], 5, 5);
    run("early_reasons", errors_before);
  endtask

  // Each limit at its boundary byte, one profile at a time.
  task automatic test_boundaries();
    int errors_before;
    errors_before = errors;
    reset_dut();
    write_threshold(1, 10_000, 8, 1'b0);
    write_profile(8, 1'b1, 1'b0, 0, 0, 1);
    for (int i = 0; i < 10; i++) send(8, 1000);
    send(8, 1);
    drain();
    expect_count("static limit at the byte", reason_count[7], 1, 1);

    reset_dut();
    write_limit(16 + port_of(16), 5000);
    for (int i = 0; i < 4; i++) send(16, 1250);
    send(17, 1);
    drain();
    expect_count("port limit at the byte", reason_count[6], 1, 1);

    reset_dut();
    write_limit(32, 7000);
    for (int i = 0; i < 7; i++) send(24 + i * 8, 1000);
    send(40, 1);
    drain();
    expect_count("buffer full at the byte", reason_count[5], 1, 1);

    // dynamic limit with alpha 1, 2 and 1/2 against a 20,000 B buffer
    for (int exponent = 7; exponent <= 9; exponent++) begin
      reset_dut();
      write_limit(32, 20_000);
      write_threshold(2, NoLimit, exponent, 1'b1);
      write_profile(32, 1'b1, 1'b0, 0, 0, 2);
      for (int i = 0; i < 30; i++) send(32, 500);
      drain();
      expect_count("dynamic limit", reason_count[8], 1, 30);
    end

    // WRED maximum with weight 0, so the average is the queue
    reset_dut();
    write_wred(1, 0, 5000, 5000, 0);
    write_profile(48, 1'b1, 1'b0, 0, 1, 0);
    for (int i = 0; i < 8; i++) send(48, 1000);
    drain();
    expect_count("WRED at the maximum", reason_count[9], 3, 3);
    run("boundaries", errors_before);
  endtask

  // Several reasons at once: the model expects the first in the specification's order.
  task automatic test_reason_order();
    int errors_before;
    errors_before = errors;
    reset_dut();
    write_limit(32, 3000);
    write_limit(16 + port_of(56), 2500);
    write_threshold(3, 2000, 0, 1'b1);
    write_wred(2, 0, 0, 0, 0);
    write_wred(2, 1, 0, 0, 0);
    write_profile(56, 1'b1, 1'b0, 0, 2, 3);
    write_profile(57, 1'b1, 1'b0, 0, 2, 0);
    write_meter(1, 64'd1 << 20, 64'd1 << 20, 1500, 1500, 1'b1, 1'b1);
    write_profile(58, 1'b1, 1'b1, 1, 2, 3);
    for (int i = 0; i < 40; i++)
      send(56 + $urandom_range(0, 2), $urandom_range(1, 1500), $urandom_range(0, 3));
    drain();
    for (int r = 3; r <= 9; r++) begin
      if (r != 4) expect_count($sformatf("reason %0d", r), reason_count[r], 0, 40);
    end
    run("reason_order", errors_before);
  endtask

  // Back-to-back arrivals on one queue with releases in consecutive slots. The model
  // tracks every count, so a lost or doubled release shows as a wrong reason later.
  task automatic test_same_queue_hazards();
    int errors_before;
    errors_before = errors;
    reset_dut();
    write_threshold(4, 6000, 8, 1'b0);
    write_profile(64, 1'b1, 1'b0, 0, 0, 4);
    write_profile(65, 1'b1, 1'b0, 0, 0, 4);
    auto_release = 1'b1;
    for (int round = 0; round < 3; round++) begin
      release_delay = round * 3;
      for (int i = 0; i < 400; i++) send(64 + (i % 5 == 4), $urandom_range(64, 1500));
      drain();
    end
    auto_release = 1'b0;
    for (int i = 0; i < 6; i++) send(64, 1000);
    send(64, 1);
    drain();
    if (reason_count[7] == 0) error("static limit never reached");
    run("same_queue_hazards", errors_before);
  endtask

  // Color rates against the model and against RFC 2698 rates.
  task automatic test_meter_colors(bit aware, bit police);
    int errors_before;
    string name;
    longint unsigned start;
    longint unsigned ticks;
    real green_ideal;
    real both_ideal;
    real green;
    real both;
    errors_before = errors;
    reset_dut(8);
    // CIR 200 and PIR 250 B per tick of 8 cycles, 80 and 100 Gb/s
    write_meter(5, 64'd200 << 20, 64'd250 << 20, 20_000, 40_000, aware, police);
    write_profile(72, 1'b1, 1'b1, 5, 0, 0);
    write_profile(73, 1'b1, 1'b1, 5, 0, 0);
    auto_release = 1'b1;
    start = cycle;
    for (int i = 0; i < 30_000; i++) begin
      send(72 + i % 2, $urandom_range(0, 3) == 0 ? 9216 : $urandom_range(64, 9216),
           aware ? $urandom_range(0, 3) : 0);
    end
    drain();
    ticks = (cycle - start) / 8;
    name = {"meter_", aware ? "aware" : "blind", "_", police ? "police" : "mark"};

    // With the offered load far above PIR, RFC 2698 gives the bursts plus the rates.
    green_ideal = 20_000.0 + 200.0 * real'(ticks);
    both_ideal = 40_000.0 + 250.0 * real'(ticks);
    green = real'(color_bytes[0]);
    both = real'(color_bytes[0] + color_bytes[1]);
    $display("RESULT %s green %.4f and green+yellow %.4f of the RFC 2698 bytes", name,
             green / green_ideal, both / both_ideal);
    if (green > 1.01 * green_ideal || both > 1.01 * both_ideal) error("colors above the rates");
    if (!aware && (green < 0.99 * green_ideal || both < 0.99 * both_ideal))
      error("colors below the rates");
    if (police && reason_count[3] == 0) error("no packet policed");
    run(name, errors_before);
  endtask

  // TICK changes under traffic, down to 3 and up to 20 cycles, each in the middle of a tick.
  task automatic test_tick_change();
    int errors_before;
    errors_before = errors;
    reset_dut(8);
    write_meter(10, 64'd20 << 20, 64'd40 << 20, 9216, 20_000, 1'b0, 1'b0);
    write_profile(152, 1'b1, 1'b1, 10, 0, 0);
    auto_release = 1'b1;
    for (int i = 0; i < 3000; i++) send(152, $urandom_range(64, 1500));
    wait_cycles(2005);
    @(negedge clk);
    control.tick = 16'd3;
    wait_cycles(2003);
    @(negedge clk);
    control.tick = 16'd20;
    drain();
    if (color_bytes[1] == 0 || color_bytes[2] == 0) error("no yellow or red to compare");
    run("tick_change", errors_before);
  endtask

  // An idle meter across three timestamp wraps comes back with exactly its burst.
  task automatic test_meter_idle_wrap();
    int errors_before;
    errors_before = errors;
    reset_dut(1);
    write_meter(6, 64'd1 << 10, 64'd1 << 11, 1500, 3000, 1'b0, 1'b0);
    write_profile(80, 1'b1, 1'b1, 6, 0, 0);
    auto_release = 1'b1;
    for (int i = 0; i < 8; i++) send(80, 1500);
    drain();
    wait_cycles(3 * (1 << 20) + 1000);
    for (int c = 0; c < 3; c++) color_bytes[c] = 0;
    send(80, 1500);
    send(80, 1500);
    send(80, 64);
    drain();
    if (color_bytes[0] != 1500 || color_bytes[1] != 1500 || color_bytes[2] != 64)
      error($sformatf(
            "after the idle: green %0d, yellow %0d, red %0d bytes",
            color_bytes[0],
            color_bytes[1],
            color_bytes[2]
            ));
    run("meter_idle_wrap", errors_before);
  endtask

  // WRED drop fraction at three averages and three colors, within four standard deviations.
  task automatic test_wred_fraction();
    int  errors_before;
    real deviation;
    errors_before = errors;
    for (int level = 0; level < 3; level++) begin
      reset_dut();
      write_profile(88, 1'b1, 1'b0, 0, 3, 0);
      write_wred(3, 0, 10_000, 1_000_000, 60_000);
      write_wred(3, 1, 5_000, 1_000_000, 40_000);
      write_wred(3, 2, 0, 1_000_000, 30_000);
      // hold the queue near 20, 30 or 40 KB with descriptors that are never released
      for (int i = 0; i < 20 + level * 10; i++) send(88, 1000, 0);
      drain();
      admitted_list.delete();
      auto_release  = 1'b1;
      release_delay = 0;
      for (int i = 0; i < 3000; i++) send(88, 64, $urandom_range(0, 2));
      drain();
      auto_release = 1'b0;
      deviation = wred_variance > 0.0 ? $sqrt(wred_variance) : 0.0;
      $display("RESULT wred_level_%0d drops %0d, expected %.1f within %.1f", level, wred_drops,
               wred_expected, 4.0 * deviation + 2.0);
      if (real'(wred_drops) - wred_expected > 4.0 * deviation + 2.0 ||
          wred_expected - real'(wred_drops) > 4.0 * deviation + 2.0) begin
        error("WRED fraction out of bound");
      end
    end
    run("wred_fraction", errors_before);
  endtask

  // Design-review finding 1: the average passes the maximum, the queue drains, and a
  // trickle is admitted because an empty queue restarts the average from zero.
  task automatic test_wred_restart();
    int errors_before;
    errors_before = errors;
    reset_dut();
    write_weight(4, 1);
    write_wred(4, 0, 2000, 6000, 4000);
    write_profile(96, 1'b1, 1'b0, 0, 4, 0);
    for (int i = 0; i < 30; i++) send(96, 1000);
    drain();
    if (reason_count[9] == 0) error("average never passed the maximum");
    auto_release = 1'b1;
    drain();
    for (int r = 0; r < 10; r++) reason_count[r] = 0;
    for (int i = 0; i < 10; i++) begin
      send(96, 100);
      drain();
      wait_cycles(50);
    end
    expect_count("trickle admitted", reason_count[0], 10, 10);
    run("wred_restart", errors_before);
  endtask

  // Two queues of one profile share the free buffer as alpha sets it.
  task automatic test_dynamic_share();
    int errors_before;
    errors_before = errors;
    reset_dut();
    write_limit(32, 60_000);
    write_threshold(5, NoLimit, 8, 1'b1);
    write_profile(104, 1'b1, 1'b0, 0, 0, 5);
    write_profile(112, 1'b1, 1'b0, 0, 0, 5);
    for (int i = 0; i < 200; i++) send(104 + (i % 2) * 8, 500);
    drain();
    $display("RESULT dynamic_share %0d and %0d B of a 60,000 B buffer (alpha 1: 20,000 each)",
             queue_bytes[104], queue_bytes[112]);
    expect_count("first queue share", 32'(queue_bytes[104]), 19_500, 20_500);
    expect_count("second queue share", 32'(queue_bytes[112]), 19_500, 20_500);
    run("dynamic_share", errors_before);
  endtask

  // A shadow batch holds intake: no beat enters while batch_hold is high.
  task automatic test_batch_hold();
    int errors_before;
    errors_before = errors;
    reset_dut();
    @(negedge clk);
    control.batch_hold = 1'b1;
    for (int i = 0; i < 4; i++) send(120, 64);
    wait_cycles(40);
    if (accept_order.size() > Cfg.InFifoDepth) error("more beats taken than the intake FIFO holds");
    if (reason_count[0] != 0) error("a beat was admitted under batch hold");
    @(negedge clk);
    control.batch_hold = 1'b0;
    drain();
    expect_count("admitted after the hold", reason_count[0], 4, 4);
    run("batch_hold", errors_before);
  endtask

  // Meter writes with bad fields are refused with result 3.
  task automatic test_meter_table();
    int errors_before;
    errors_before = errors;
    reset_dut();
    write_meter(2, 0, 64'd1 << 20, 1500, 1500, 1'b0, 1'b0, 3);
    write_meter(2, 64'd2 << 20, 64'd1 << 20, 1500, 1500, 1'b0, 1'b0, 3);
    write_meter(2, 64'd1 << 20, 64'd1 << 20, 1499, 1500, 1'b0, 1'b0, 3);
    write_meter(2, 64'd1 << 20, 64'd1 << 20, 1500, (1 << 20) + 1, 1'b0, 1'b0, 3);
    // 64 kb/s and 100 Gb/s at TICK 64 are 1,342.18 and 2,097,152,000
    write_meter(2, 1342, 64'd1 << 20, 1500, 1500, 1'b0, 1'b0, 3);
    write_meter(2, 1343, 2097152001, 1500, 1500, 1'b0, 1'b0, 3);
    write_meter(2, 1343, 2097152000, 1500, 1500, 1'b0, 1'b0, 0);
    write_meter(2, 64'd1 << 20, 64'd1 << 20, 1 << 20, 1500, 1'b1, 1'b1, 0);
    run("meter_table", errors_before);
  endtask

  // Random profiles, thresholds and traffic on eight queues with releases.
  task automatic test_random_mix();
    int errors_before;
    errors_before = errors;
    reset_dut(4);
    write_limit(32, 25_000);
    write_limit(16 + port_of(128), 15_000);
    write_threshold(6, 12_000, 7, 1'b1);
    write_weight(6, 2);
    write_wred(6, 0, 4000, 16_000, 20_000);
    write_wred(6, 1, 2000, 10_000, 10_000);
    write_wred(6, 2, 0, 6000, 5000);
    write_meter(7, 64'd30 << 20, 64'd60 << 20, 9216, 20_000, 1'b1, 1'b0);
    write_meter(8, 64'd20 << 20, 64'd30 << 20, 9216, 9216, 1'b0, 1'b1);
    for (int q = 128; q < 144; q++) write_profile(q, q != 135, q % 3 != 0, 7 + q % 2, 6, 6);
    auto_release = 1'b1;
    for (int round = 0; round < 4; round++) begin
      release_delay = round * 5;
      for (int i = 0; i < 1500; i++)
      send(128 + $urandom_range(0, 15), $urandom_range(1, 9216), $urandom_range(0, 3));
      drain();
    end
    for (int r = 2; r <= 9; r++) begin
      if (r != 4 && reason_count[r] == 0) error($sformatf("reason %0d never fired", r));
    end
    run("random_mix", errors_before);
  endtask

  // Reset in mid-traffic with every table set: the tables return to their reset values
  // and a beat waiting at the intake is taken in the first cycle it opens.
  task automatic test_reset_mid_traffic();
    int errors_before;
    table_rsp_t response;
    logic [TableDataWidth-1:0] expected;
    errors_before = errors;
    reset_dut();
    write_limit(32, 30_000);
    write_threshold(7, 8000, 9, 1'b1);
    write_wred(7, 1, 1000, 9000, 5000);
    write_meter(9, 64'd50 << 20, 64'd80 << 20, 9216, 12_000, 1'b1, 1'b1);
    for (int q = 144; q < 152; q++) write_profile(q, 1'b1, 1'b1, 9, 7, 7);
    auto_release = 1'b1;
    for (int i = 0; i < 400; i++)
      send(144 + $urandom_range(0, 7), $urandom_range(64, 9216), $urandom_range(0, 3));
    wait_cycles(300);
    fork
      reset_dut();
      begin
        wait (rst_n === 1'b0);
        wait (rst_n === 1'b1);
        @(posedge clk);
        send(144, 1000, 1);
        while (!s_axis_tready) @(posedge clk);
        if (!s_axis_tvalid) error("no beat waiting in the first open cycle");
      end
    join
    drain();
    expect_count("beat after reset admitted", reason_count[0], 1, 1);
    table_access(TableThreshold, 7, 1'b0, '0, response);
    expected = '0;
    expected[29:0] = '1;
    expected[35:32] = 4'd8;
    if (response.data != expected) error("threshold profile not at its reset value");
    table_access(TableThreshold, 32, 1'b0, '0, response);
    if (response.data != TableDataWidth'(30'h3FFF_FFFF))
      error("buffer size not at its reset value");
    table_access(TableWred, 29, 1'b0, '0, response);
    expected = '0;
    expected[29:0] = '1;
    expected[61:32] = '1;
    if (response.data != expected) error("WRED entry not at its reset value");
    table_access(TableMeter, 9, 1'b0, '0, response);
    expected = '0;
    expected[31:0] = 32'd2097152000;
    expected[63:32] = 32'd2097152000;
    expected[84:64] = 21'(1 << 20);
    expected[116:96] = 21'(1 << 20);
    if (response.data != expected) error("meter entry not at its reset value");
    run("reset_mid_traffic", errors_before);
  endtask

  // WATCHDOG
  initial begin
    #(WatchdogCycles * 2.5);
    $display("ERROR watchdog expired");
    $display("admit: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  function automatic bit selected(string name);
    if (chosen_case == name) case_found = 1'b1;
    return chosen_case == "" || chosen_case == name;
  endfunction

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 32'h6164_6d74;  // "admt"
    void'($urandom(seed));
    if (!$value$plusargs("CASE=%s", chosen_case)) chosen_case = "";
    errors = 0;
    passed = 0;
    failed = 0;
    next_handle = 1;
    if (selected("early_reasons")) test_early_reasons();
    if (selected("boundaries")) test_boundaries();
    if (selected("reason_order")) test_reason_order();
    if (selected("same_queue_hazards")) test_same_queue_hazards();
    if (selected("meter_blind_mark")) test_meter_colors(1'b0, 1'b0);
    if (selected("meter_aware_mark")) test_meter_colors(1'b1, 1'b0);
    if (selected("meter_blind_police")) test_meter_colors(1'b0, 1'b1);
    if (selected("meter_aware_police")) test_meter_colors(1'b1, 1'b1);
    if (selected("meter_idle_wrap")) test_meter_idle_wrap();
    if (selected("tick_change")) test_tick_change();
    if (selected("wred_fraction")) test_wred_fraction();
    if (selected("wred_restart")) test_wred_restart();
    if (selected("dynamic_share")) test_dynamic_share();
    if (selected("batch_hold")) test_batch_hold();
    if (selected("meter_table")) test_meter_table();
    if (selected("random_mix")) test_random_mix();
    if (selected("reset_mid_traffic")) test_reset_mid_traffic();

    if (chosen_case != "" && !case_found) begin
      $display("FAIL no case named %s", chosen_case);
      failed++;
    end
    $display("admit: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

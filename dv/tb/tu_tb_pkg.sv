/* verilator lint_off DECLFILENAME */  // the testbench API names the package and its class tu_env
/* verilator lint_off UNUSEDSIGNAL */  // int arguments and beats carry fields narrower than 32 bits
package tu_tb_pkg;
  import tu_pkg::*;
  import tu_model_pkg::*;

  import "DPI-C" function longint tu_regs_value(input string name);
  import "DPI-C" function int tu_tb_error_count();
  import "DPI-C" function void tu_tb_exit(input int status);

  // LENGTH MIXES
  localparam int LenFixed = 0;  // 64 B
  localparam int LenMix = 1;  // 64, 500, 1,500 and 9,216 B weighted 7:4:4:1
  localparam int LenUniform = 2;  // 1 to 9,216 B

  // LIMITS FROM THE SPECIFICATION
  localparam int MinPacketBytes = 64;
  localparam int MaxPacketBytes = 9216;
  localparam int NumQueues = 32768;
  localparam int NumPorts = 16;
  localparam int NumDescriptors = 65536;
  localparam int PauseLimitCycles = 16;
  localparam int ResetSyncCycles = 2;
  localparam longint CreditCounterMax = (longint'(1) << CreditWidth) - 1;
  localparam int CreditReturnMax = (1 << CreditReturnWidth) - 1;

  // TESTBENCH DEFAULTS
  localparam int DefaultResetCycles = 16;
  localparam int DefaultPoolBytes = 32768;
  localparam int DefaultDrainBytes = 32;  // per cycle, about 100 Gb/s at 400 MHz
  localparam int DefaultCreditLatency = 16;
  localparam longint DefaultCycleLimit = 200_000;
  localparam longint InitLimitCycles = 100_000;
  localparam longint TableLimitCycles = 100_000;
  localparam int ErrorPrintLimit = 100;
  localparam int AssertionLimit = 20;  // simulator errors that end a test early
  localparam bit [31:0] FirstHandle = 32'h1000_0001;

  // Values of slot_outcome_e, counted from the top's slot outcome net.
  localparam int SlotOutcomes = 8;

  // Result of table_write and table_read when the TABLE_CMD write itself ends with pslverr.
  localparam int TableCmdRefused = -1;

  typedef struct {
    bit [15:0] length;
    bit [15:0] queue_id;
    longint    cycle;
  } handle_info_t;

  typedef struct {
    longint accept_cycle;
    longint cycle;
    int     port;
    int     length;
    int     queue_id;
    int     color;
    bit     discard;
    int     reason;
  } outcome_t;

  typedef struct {
    longint due;
    int     port;
    int     bytes;
  } credit_return_t;

  // ADMISSION TABLES
  localparam int MeterTable = 8;
  localparam int ThresholdTable = 9;
  localparam int WredTable = 10;
  localparam int PortLimitIndex = 16;  // threshold entry of port 0
  localparam int BufferSizeIndex = 32;
  localparam int WredWeightSlot = 3;
  localparam longint UnlimitedBytes = (longint'(1) << 30) - 1;
  localparam real CycleSeconds = 2.5e-9;

  // Meter rate field for a rate in bit/s, in bytes per tick with 20 fraction bits.
  function automatic longint meter_rate(real bits_per_second, int tick);
    return longint'(bits_per_second / 8.0 * real'(tick) * CycleSeconds * 1048576.0);
  endfunction

  // Bytes per cycle that a rate field gives.
  function automatic real rate_bytes_per_cycle(longint rate, int tick);
    return real'(rate) / 1048576.0 / real'(tick);
  endfunction

  function automatic bit [127:0] meter_entry(longint cir, longint pir, longint cbs, longint pbs,
                                             bit aware, bit police);
    bit [127:0] entry = '0;
    entry[31:0] = 32'(cir);
    entry[63:32] = 32'(pir);
    entry[84:64] = 21'(cbs);
    entry[88] = aware;
    entry[89] = police;
    entry[116:96] = 21'(pbs);
    return entry;
  endfunction

  // Queue profile of an enabled queue.
  function automatic bit [127:0] profile_entry(int threshold_profile, int wred_profile, int meter,
                                               bit meter_on);
    bit [127:0] entry = '0;
    entry[3:0] = 4'(threshold_profile);
    entry[7:4] = 4'(wred_profile);
    entry[19:8] = 12'(meter);
    entry[20] = meter_on;
    entry[21] = 1'b1;
    return entry;
  endfunction

  function automatic bit [127:0] threshold_entry(longint static_limit, int exponent, bit dynamic);
    bit [127:0] entry = '0;
    entry[29:0] = 30'(static_limit);
    entry[35:32] = 4'(exponent);
    entry[36] = dynamic;
    return entry;
  endfunction

  // Port limit or buffer size.
  function automatic bit [127:0] limit_entry(longint bytes);
    bit [127:0] entry = '0;
    entry[29:0] = 30'(bytes);
    return entry;
  endfunction

  function automatic bit [127:0] wred_entry(longint min, longint max, longint span);
    bit [127:0] entry = '0;
    entry[29:0] = 30'(min);
    entry[61:32] = 30'(max);
    entry[87:64] = 24'(span);
    return entry;
  endfunction

  function automatic bit [127:0] wred_weight_entry(int weight);
    bit [127:0] entry = '0;
    entry[3:0] = 4'(weight);
    return entry;
  endfunction

  // Train for a color-blind meter with a 9,500 B committed and a 20,500 B peak
  // burst, whose rates refill under one byte while it passes. Each bucket
  // runs out exactly on a short packet, so a bucket one byte off changes a
  // color: ten green, twelve yellow, then red.
  localparam int MeterTrainPackets = 26;
  localparam longint MeterTrainCbs = 9500;
  localparam longint MeterTrainPbs = 20_500;

  function automatic int meter_train_length(int i);
    if (i < 9) return 1000;
    if (i == 9) return 500;
    if (i == 10) return 1;
    if (i < 21) return 1000;
    if (i == 21) return 999;
    if (i == 22) return 1;
    return 1000;
  endfunction

  function automatic int meter_train_color(int i);
    return i < 10 ? 0 : i < 22 ? 1 : 2;
  endfunction

  // Expected color of an unmetered descriptor.
  function automatic int precedence_color(int precedence);
    return (precedence == 0) ? int'(ColorGreen) : (precedence == 1) ? int'(ColorYellow) :
        int'(ColorRed);
  endfunction

  // Port of a queue under the reset-value tree map.
  function automatic int default_port(int queue_id);
    return (queue_id >= NumQueues) ? 0 : (queue_id / 64) % NumPorts;
  endfunction

  class tu_env;
    virtual tu_tb_if vif;
    tu_model model;
    int errors;
    longint cycle;
    longint cycle_limit;
    bit trace;  // +TRACE prints every monitored transfer
    int assertion_limit;  // +ASSERT_LIMIT=<n> overrides the default
    event sampled;  // fired after every clock edge has been sampled

    // RANDOM SOURCE
    local bit [63:0] rng_state;

    // REGISTER MAP
    int reg_id;
    int reg_control;
    int reg_overhead;
    int reg_status;
    int reg_error;
    int reg_table_index;
    int reg_table_cmd;
    int reg_table_status;
    int reg_table_data[4];
    bit [31:0] id_value;
    bit [31:0] control_enqueue;
    bit [31:0] control_dequeue;
    bit [31:0] status_init_done;
    bit [31:0] table_cmd_write;
    bit [31:0] table_cmd_clear;
    bit [31:0] table_cmd_stage;
    int reg_batch_cmd;
    int reg_batch_status;
    bit [31:0] batch_cmd_commit;
    bit [31:0] batch_cmd_discard;
    bit [31:0] batch_status_staged_mask;
    bit [31:0] batch_status_busy;
    bit [31:0] batch_status_done;
    int batch_status_result_shift;
    bit [31:0] batch_status_result_mask;
    int batch_status_entry_shift;
    bit [31:0] batch_status_entry_mask;
    int batch_status_code_shift;
    bit [31:0] batch_status_code_mask;
    longint batch_busy_last;  // last BATCH_STATUS read of a commit that showed busy
    longint batch_free_first;  // the read after it, which showed the commit ended
    bit [31:0] batch_status_last;  // BATCH_STATUS read at the end of the last commit
    bit [31:0] table_status_busy;
    bit [31:0] table_status_done;
    int table_status_result_shift;
    bit [31:0] table_status_result_mask;

    // APB MASTER
    bit apb_ready_seen;
    bit [31:0] apb_rdata_seen;
    bit apb_slverr_seen;
    int apb_wait_states;  // wait states of the last access
    longint apb_done_cycle;  // cycle in which the last access completed

    // AXI SOURCE
    bit [127:0] directed[$];
    longint directed_posted;
    longint directed_done;
    bit beat_valid;
    bit beat_directed;
    bit [127:0] beat_data;
    int gap_percent;
    bit traffic_on;
    int traffic_num;
    int traffic_den;
    int traffic_lo;
    int traffic_hi;
    int traffic_len_kind;
    int traffic_stay_percent;  // chance that a beat goes to the subscriber of the beat before
    int traffic_last_queue;
    longint traffic_credit;
    bit [31:0] next_handle;
    bit [31:0] last_handle;

    // BUFFER MODEL
    int expected_reason[bit [31:0]];  // outcomes a test checks by handle, 0 for a dequeue
    handle_info_t outstanding[bit [31:0]];
    bit [31:0] queue_order[int][$];
    outcome_t outcomes[bit [31:0]];
    longint accepted;
    longint dequeued;
    longint discarded;
    longint dequeued_bytes;

    // MAC PORTS
    int pool[NumPorts];
    int drain_num[NumPorts];
    int drain_den[NumPorts];
    longint drain_acc[NumPorts];
    int transmit[NumPorts][$];
    int transmit_left[NumPorts];
    credit_return_t returns[$];
    bit credit_presented;
    int credit_latency;
    longint credit_mirror[NumPorts];
    bit [NumPorts-1:0] credit_saturated;
    longint release_cycle;
    longint since_release;
    longint first_ready_cycle;
    longint first_return_cycle;

    // SLOT OUTCOMES
    longint slot_count[SlotOutcomes];
    longint slot_reports;

    // PAUSE
    bit [MaxPorts-1:0][ClassSlots-1:0] pause_value;
    bit [MaxPorts-1:0][ClassSlots-1:0] pause_seen;
    bit [MaxPorts-1:0][ClassSlots-1:0] pause_enable;
    longint pause_rise[NumPorts][ClassSlots];
    longint pause_auto_release[NumPorts][ClassSlots];
    int pause_toggle_ppm;
    int pause_max_cycles;

    function new(virtual tu_tb_if bus, string seed_name);
      vif = bus;
      model = new();
      cycle_limit = DefaultCycleLimit;
      trace = $test$plusargs("TRACE");
      if (!$value$plusargs("ASSERT_LIMIT=%d", assertion_limit)) assertion_limit = AssertionLimit;
      seed(seed_name);
      load_register_map();
      next_handle = FirstHandle;
      gap_percent = 0;
      credit_latency = DefaultCreditLatency;
      for (int p = 0; p < NumPorts; p++) begin
        pool[p] = DefaultPoolBytes;
        drain_num[p] = DefaultDrainBytes;
        drain_den[p] = 1;
      end
      pause_enable = '1;
      release_cycle = -1;
      first_ready_cycle = -1;
      first_return_cycle = -1;

      // Inputs at time zero. The testbench then pulls rst_ni low so that the
      // design sees a falling edge before the first clock.
      vif.rst_ni = 1'b1;
      vif.s_axis_tvalid = 1'b0;
      vif.s_axis_tdata = '0;
      vif.s_axis_tlast = 1'b1;
      vif.credit_valid_i = 1'b0;
      vif.credit_port_i = '0;
      vif.credit_bytes_i = '0;
      vif.pause_i = '0;
      vif.psel_i = 1'b0;
      vif.penable_i = 1'b0;
      vif.pwrite_i = 1'b0;
      vif.pprot_i = '0;
      vif.paddr_i = '0;
      vif.pwdata_i = '0;
      vif.pstrb_i = '0;
    endfunction

    // GENERAL
    function longint now();
      return cycle;
    endfunction

    function void error(string message);
      errors++;
      if (errors <= ErrorPrintLimit) $display("ENV ERROR cycle %0d: %s", cycle, message);
      if (errors == ErrorPrintLimit) $display("ENV ERROR further errors are counted only");
    endfunction

    function void set_cycle_limit(longint cycles);
      cycle_limit = cycles;
    endfunction

    function void seed(string name);
      bit [63:0] hash = 64'hcbf2_9ce4_8422_2325;
      for (int i = 0; i < name.len(); i++) hash = (hash ^ 64'(name[i])) * 64'h0000_0100_0000_01b3;
      rng_state = (hash == 0) ? 64'd1 : hash;
    endfunction

    function bit [31:0] rand32();
      rng_state ^= rng_state >> 12;
      rng_state ^= rng_state << 25;
      rng_state ^= rng_state >> 27;
      return 32'((rng_state * 64'h2545_f491_4f6c_dd1d) >> 32);
    endfunction

    function int rand_range(int low, int high);
      return low + int'(rand32() % 32'(high - low + 1));
    endfunction

    function int packet_length(int len_kind);
      int pick;
      case (len_kind)
        LenFixed: return MinPacketBytes;
        LenMix: begin
          pick = rand_range(0, 15);
          if (pick < 7) return MinPacketBytes;
          if (pick < 11) return 500;
          if (pick < 15) return 1500;
          return MaxPacketBytes;
        end
        default: return rand_range(1, MaxPacketBytes);
      endcase
    endfunction

    function int register_value(string name);
      longint value = tu_regs_value(name);
      if (value < 0) error($sformatf("register header has no %s", name));
      return int'(value);
    endfunction

    function void load_register_map();
      reg_id = register_value("ID");
      reg_control = register_value("CONTROL");
      reg_overhead = register_value("OVERHEAD");
      reg_status = register_value("STATUS");
      reg_error = register_value("ERROR");
      reg_table_index = register_value("TABLE_INDEX");
      reg_table_cmd = register_value("TABLE_CMD");
      reg_table_status = register_value("TABLE_STATUS");
      reg_table_data[0] = register_value("TABLE_DATA0");
      reg_table_data[1] = register_value("TABLE_DATA1");
      reg_table_data[2] = register_value("TABLE_DATA2");
      reg_table_data[3] = register_value("TABLE_DATA3");
      id_value = register_value("ID_VALUE");
      control_enqueue = register_value("CONTROL_ENQUEUE_ENABLE");
      control_dequeue = register_value("CONTROL_DEQUEUE_ENABLE");
      status_init_done = register_value("STATUS_INIT_DONE");
      table_cmd_write = register_value("TABLE_CMD_WRITE");
      table_cmd_clear = register_value("TABLE_CMD_CLEAR");
      table_cmd_stage = register_value("TABLE_CMD_STAGE");
      reg_batch_cmd = register_value("BATCH_CMD");
      reg_batch_status = register_value("BATCH_STATUS");
      batch_cmd_commit = register_value("BATCH_CMD_COMMIT");
      batch_cmd_discard = register_value("BATCH_CMD_DISCARD");
      batch_status_staged_mask = register_value("BATCH_STATUS_STAGED_MASK");
      batch_status_busy = register_value("BATCH_STATUS_BUSY");
      batch_status_done = register_value("BATCH_STATUS_DONE");
      batch_status_result_shift = register_value("BATCH_STATUS_RESULT_SHIFT");
      batch_status_result_mask = register_value("BATCH_STATUS_RESULT_MASK");
      batch_status_entry_shift = register_value("BATCH_STATUS_ENTRY_SHIFT");
      batch_status_entry_mask = register_value("BATCH_STATUS_ENTRY_MASK");
      batch_status_code_shift = register_value("BATCH_STATUS_CODE_SHIFT");
      batch_status_code_mask = register_value("BATCH_STATUS_CODE_MASK");
      table_status_busy = register_value("TABLE_STATUS_BUSY");
      table_status_done = register_value("TABLE_STATUS_DONE");
      table_status_result_shift = register_value("TABLE_STATUS_RESULT_SHIFT");
      table_status_result_mask = register_value("TABLE_STATUS_RESULT_MASK");
    endfunction

    // MONITORS
    // Called at every rising edge, before the design's flops update.
    function void sample();
      cycle++;
      if (vif.rst_ni !== 1'b1) since_release = 0;
      else since_release++;

      sample_pause();
      apb_ready_seen = vif.psel_i && vif.penable_i && vif.pready_o;
      apb_rdata_seen = vif.prdata_o;
      apb_slverr_seen = vif.pslverr_o;

      if (vif.rst_ni !== 1'b1 || since_release <= longint'(ResetSyncCycles)) begin
        // A flop whose random initial value matches its reset value sees no falling
        // reset edge in simulation, so the asynchronous reset acts only from the first
        // clock edge. The first sample still shows the initial values.
        if (cycle > 1) check_quiet();
        ->sampled;
        return;
      end

      if (vif.s_axis_tvalid && vif.s_axis_tready) begin
        on_accept(vif.s_axis_tdata);
        beat_valid = 1'b0;
        if (beat_directed) directed_done++;
      end
      if (vif.deq_valid_o) on_output();
      if (vif.slot_outcome_valid === 1'b1) count_slot(vif.slot_outcome);
      if (vif.credit_ready_o && first_ready_cycle < 0) first_ready_cycle = cycle;
      if (vif.credit_valid_i && vif.credit_ready_o) on_credit_taken();
      drain_ports();
      ->sampled;
    endfunction

    function void count_slot(slot_outcome_e outcome);
      slot_reports++;
      if (int'(outcome) < SlotOutcomes) slot_count[int'(outcome)]++;
    endfunction

    function void slot_count_clear();
      slot_reports = 0;
      foreach (slot_count[i]) slot_count[i] = 0;
    endfunction

    function void check_quiet();
      if (vif.s_axis_tready) error("s_axis_tready high during reset");
      if (vif.deq_valid_o) error("deq_valid_o high during reset");
      if (vif.credit_ready_o) error("credit_ready_o high during reset");
      if (vif.pready_o) error("pready_o high during reset");
    endfunction

    function void sample_pause();
      if (vif.pause_i == pause_seen) return;
      for (int p = 0; p < NumPorts; p++) begin
        for (int c = 0; c < ClassSlots; c++) begin
          if (vif.pause_i[p][c] && !pause_seen[p][c]) pause_rise[p][c] = cycle;
        end
      end
      pause_seen = vif.pause_i;
      if (trace) $display("TRACE %0d pause %h", cycle, pause_seen);
      model.on_pause(cycle, pause_seen);
    endfunction

    function void on_accept(bit [127:0] tdata);
      bit [31:0] handle = tdata[31:0];
      handle_info_t info;
      accepted++;
      if (trace) $display("TRACE %0d accept %h", cycle, tdata);
      model.on_accept(cycle, tdata);
      if (outstanding.exists(handle))
        error($sformatf("handle %h taken again while outstanding", handle));
      info.length = tdata[47:32];
      info.queue_id = tdata[63:48];
      info.cycle = cycle;
      outstanding[handle] = info;
      queue_order[int'(info.queue_id)].push_back(handle);
    endfunction

    function void on_output();
      outcome_t out;
      bit [31:0] handle = vif.deq_handle_o;
      int class_id;
      out.cycle = cycle;
      out.port = int'(vif.deq_port_o);
      out.length = int'(vif.deq_length_o);
      out.queue_id = int'(vif.deq_queue_o);
      out.color = int'(vif.deq_color_o);
      out.discard = vif.deq_discard_o;
      out.reason = int'(vif.deq_reason_o);
      if (trace)
        $display("TRACE %0d output port %0d handle %h length %0d queue %0d color %0d %s %0d",
                 cycle, out.port, handle, out.length, out.queue_id, out.color,
                 out.discard ? "discard reason" : "dequeue reason", out.reason);
      model.on_output(cycle, out.port, handle, out.length, out.queue_id, out.color, out.discard,
                      out.reason);
      outcomes[handle] = out;
      if (out.discard) discarded++;
      else begin
        dequeued++;
        dequeued_bytes += longint'(out.length);
      end

      // Buffer handle comes back once
      if (!outstanding.exists(handle)) begin
        error($sformatf("handle %h out on port %0d but not outstanding", handle, out.port));
      end else begin
        outcomes[handle].accept_cycle = outstanding[handle].cycle;
        if (int'(outstanding[handle].length) != out.length ||
            int'(outstanding[handle].queue_id) != out.queue_id)
          error($sformatf(
              "handle %h out with length %0d queue %0d, sent with length %0d queue %0d", handle,
              out.length, out.queue_id, outstanding[handle].length, outstanding[handle].queue_id));
        remove_from_order(handle, int'(outstanding[handle].queue_id), out.discard);
        outstanding.delete(handle);
      end

      if (out.discard && out.reason == 0) error($sformatf("discard of %h without reason", handle));
      if (!out.discard && out.reason != 0)
        error($sformatf("dequeue of %h with reason %0d", handle, out.reason));
      if (out.discard) return;

      // Credit covers every dequeue
      if (credit_mirror[out.port] < longint'(out.length))
        error($sformatf("port %0d dequeue of %0d B with %0d B of credit", out.port, out.length,
                        credit_mirror[out.port]));
      credit_mirror[out.port] -= longint'(out.length);

      // Paused class stops within the limit
      class_id = out.queue_id % ClassSlots;
      if (pause_seen[out.port][class_id] && pause_enable[out.port][class_id] &&
          cycle - pause_rise[out.port][class_id] > longint'(PauseLimitCycles))
        error($sformatf("port %0d class %0d dequeue %0d cycles after its pause rose", out.port,
                        class_id, cycle - pause_rise[out.port][class_id]));

      transmit[out.port].push_back(out.length);
    endfunction

    // A dequeue must be the oldest handle of its queue still held. A discard
    // leaves at admission and is usually the newest.
    function void remove_from_order(bit [31:0] handle, int queue_id, bit discard);
      int size;
      if (!queue_order.exists(queue_id)) return;
      size = queue_order[queue_id].size();
      if (!discard && size > 0 && queue_order[queue_id][0] != handle)
        error($sformatf("queue %0d sent handle %h ahead of older handle %h", queue_id, handle,
                        queue_order[queue_id][0]));
      for (int i = 0; i < size; i++) begin
        int index = discard ? size - 1 - i : i;
        if (queue_order[queue_id][index] == handle) begin
          queue_order[queue_id].delete(index);
          break;
        end
      end
      if (queue_order[queue_id].size() == 0) queue_order.delete(queue_id);
    endfunction

    function void on_credit_taken();
      int port = int'(vif.credit_port_i);
      int bytes = int'(vif.credit_bytes_i);
      if (trace) $display("TRACE %0d credit port %0d bytes %0d", cycle, port, bytes);
      model.on_credit(cycle, port, bytes);
      if (first_return_cycle < 0) first_return_cycle = cycle;
      credit_mirror[port] += longint'(bytes);
      if (credit_mirror[port] > CreditCounterMax) begin
        credit_mirror[port] = CreditCounterMax;
        credit_saturated[port] = 1'b1;
      end
      if (credit_presented) void'(returns.pop_front());
      else error("credit return taken while none was presented");
      credit_presented = 1'b0;
    endfunction

    // The MAC sends each packet at its port rate and returns its length after
    // the credit latency.
    function void drain_ports();
      for (int p = 0; p < NumPorts; p++) begin
        longint bytes;
        if (transmit[p].size() == 0) continue;
        drain_acc[p] += longint'(drain_num[p]);
        bytes = drain_acc[p] / longint'(drain_den[p]);
        drain_acc[p] -= bytes * longint'(drain_den[p]);
        while (bytes > 0 && transmit[p].size() > 0) begin
          int left = transmit[p][0] - transmit_left[p];
          if (bytes >= longint'(left)) begin
            bytes -= longint'(left);
            schedule_return(cycle + longint'(credit_latency), p, transmit[p].pop_front());
            transmit_left[p] = 0;
          end else begin
            transmit_left[p] += int'(bytes);
            bytes = 0;
          end
        end
        if (transmit[p].size() == 0) drain_acc[p] = 0;
      end
    endfunction

    function void schedule_return(longint due, int port, int bytes);
      credit_return_t entry;
      int position = returns.size();
      entry.due = due;
      entry.port = port;
      entry.bytes = bytes;

      // The presented head stays first.
      while (position > (credit_presented ? 1 : 0) && returns[position-1].due > due) position--;
      returns.insert(position, entry);
    endfunction

    // DRIVERS
    // Called at every falling edge.
    function void drive();
      drive_source();
      drive_credit();
      drive_pause();
    endfunction

    function void drive_source();
      if (traffic_on) begin
        traffic_credit += longint'(traffic_num);
        if (traffic_credit > 4 * longint'(traffic_den)) traffic_credit = 4 * longint'(traffic_den);
      end
      if (!beat_valid && !(gap_percent > 0 && rand_range(0, 99) < gap_percent)) begin
        if (directed.size() > 0) begin
          beat_data = directed.pop_front();
          beat_directed = 1'b1;
          beat_valid = 1'b1;
        end else if (traffic_on && traffic_credit >= longint'(traffic_den)) begin
          traffic_credit -= longint'(traffic_den);
          beat_data = make_beat(traffic_queue(), packet_length(traffic_len_kind), 0);
          beat_directed = 1'b0;
          beat_valid = 1'b1;
        end
      end
      vif.s_axis_tvalid = beat_valid;
      vif.s_axis_tdata = beat_valid ? beat_data : {rand32(), rand32(), rand32(), rand32()};
      vif.s_axis_tlast = 1'b1;
    endfunction

    function void drive_credit();
      if (!credit_presented && returns.size() > 0 && returns[0].due <= cycle + 1 &&
          vif.rst_ni === 1'b1)
        credit_presented = 1'b1;
      vif.credit_valid_i = credit_presented;
      if (credit_presented) begin
        vif.credit_port_i = PortWidth'(returns[0].port);
        vif.credit_bytes_i = CreditReturnWidth'(returns[0].bytes);
      end
    endfunction

    function void drive_pause();
      for (int p = 0; p < NumPorts; p++) begin
        for (int c = 0; c < ClassSlots; c++) begin
          if (pause_auto_release[p][c] != 0 && cycle >= pause_auto_release[p][c]) begin
            pause_value[p][c] = 1'b0;
            pause_auto_release[p][c] = 0;
          end
        end
      end
      if (pause_toggle_ppm > 0 && rand_range(0, 999_999) < pause_toggle_ppm) begin
        int p = rand_range(0, NumPorts - 1);
        int c = rand_range(0, ClassSlots - 1);
        if (!pause_value[p][c]) begin
          pause_value[p][c] = 1'b1;
          pause_auto_release[p][c] = cycle + longint'(rand_range(1, pause_max_cycles));
        end
      end
      vif.pause_i = pause_value;
    endfunction

    // Queue of the next random beat. With a stay chance set, a beat follows
    // the one before it to a random class of the same subscriber, so each
    // subscriber sees short trains while its long-run share stays even.
    function int traffic_queue();
      int first_queue;
      if (traffic_stay_percent > 0 && traffic_last_queue >= 0 &&
          rand_range(0, 99) < traffic_stay_percent) begin
        first_queue = traffic_last_queue - traffic_last_queue % ClassSlots;
        if (first_queue >= traffic_lo && first_queue + ClassSlots - 1 <= traffic_hi) begin
          traffic_last_queue = first_queue + rand_range(0, ClassSlots - 1);
          return traffic_last_queue;
        end
      end
      traffic_last_queue = rand_range(traffic_lo, traffic_hi);
      return traffic_last_queue;
    endfunction

    // Descriptor beat with random reserved bits.
    function bit [127:0] make_beat(int queue_id, int length, int precedence);
      bit [63:0] filler = {rand32(), rand32()};
      return {filler[61:0], precedence[1:0], queue_id[15:0], length[15:0], new_handle()};
    endfunction

    function bit [31:0] new_handle();
      last_handle = next_handle;
      next_handle++;
      return last_handle;
    endfunction

    // TIMING
    task wait_cycles(int n);
      repeat (n) @(sampled);
    endtask

    // Ends the test at its cycle limit, or once the design's assertions have
    // failed often enough that the rest of the run would only repeat them.
    task watchdog();
      forever begin
        @(sampled);
        if (cycle >= cycle_limit) begin
          error($sformatf("watchdog: cycle limit %0d reached", cycle_limit));
          return;
        end
        if (tu_tb_error_count() >= assertion_limit) begin
          error($sformatf("test stopped after %0d assertion failures", assertion_limit));
          return;
        end
      end
    endtask

    // RESET
    // The source is not reset, so a beat on the bus waits through a reset. The
    // buffer and the MAC restart with the block.
    task reset_begin();
      @(negedge vif.clk_i);
      vif.rst_ni = 1'b0;
      outstanding.delete();
      queue_order.delete();
      for (int p = 0; p < NumPorts; p++) begin
        transmit[p].delete();
        transmit_left[p] = 0;
        drain_acc[p] = 0;
        credit_mirror[p] = 0;
      end
      returns.delete();
      credit_presented = 1'b0;
      vif.credit_valid_i = 1'b0;
      credit_saturated = '0;
      pause_enable = '1;
      model.on_reset(cycle);
      model.on_pause(cycle, pause_seen);
    endtask

    task reset_end();
      @(negedge vif.clk_i);
      vif.rst_ni = 1'b1;
      release_cycle = cycle;
      model.on_release(cycle);
      first_ready_cycle = -1;
      first_return_cycle = -1;
      for (int p = 0; p < NumPorts; p++) credit_return(p, pool[p]);
    endtask

    task reset(int cycles);
      reset_begin();
      repeat (cycles) @(negedge vif.clk_i);
      reset_end();
    endtask

    task wait_ready();
      bit [31:0] status;
      bit slverr;
      longint begin_cycle = cycle;
      forever begin
        reg_read(reg_status, status, slverr);
        if (!slverr && (status & status_init_done) != 0) break;
        if (cycle - begin_cycle > InitLimitCycles) begin
          error("STATUS never showed initialization done");
          break;
        end
        wait_cycles(64);
      end
    endtask

    task start();
      reset(DefaultResetCycles);
      wait_ready();
    endtask

    // TRAFFIC
    function bit [31:0] post(int queue_id, int length, int precedence = 0);
      directed.push_back(make_beat(queue_id, length, precedence));
      directed_posted++;
      return last_handle;
    endfunction

    function void post_raw(bit [127:0] tdata);
      directed.push_back(tdata);
      directed_posted++;
    endfunction

    // Posts a beat whose outcome the test knows from the specification.
    function bit [31:0] post_expect(int queue_id, int length, int precedence, int reason);
      bit [31:0] handle = post(queue_id, length, precedence);
      expected_reason[handle] = reason;
      return handle;
    endfunction

    // Posts the meter train to a queue, with the reason each beat must get.
    function void post_meter_train(int queue_id, bit police, ref bit [31:0] handles[$]);
      for (int i = 0; i < MeterTrainPackets; i++) begin
        int reason = police && meter_train_color(i) == 2 ? 3 : 0;
        handles.push_back(post_expect(queue_id, meter_train_length(i), 0, reason));
      end
    endfunction

    // Beats of a finished meter train whose color differs from the expected one.
    function int meter_train_misses(bit [31:0] handles[$]);
      int misses = 0;
      foreach (handles[i]) begin
        if (!outcomes.exists(handles[i]) || outcomes[handles[i]].color != meter_train_color(i)) begin
          misses++;
          error($sformatf("meter train beat %0d of %0d B: color %0d, expected %0d", i,
                          meter_train_length(i), outcomes.exists(handles[i]) ?
                          outcomes[handles[i]].color : -1, meter_train_color(i)));
        end
      end
      return misses;
    endfunction

    function void check_expected();
      foreach (expected_reason[handle]) begin
        if (!outcomes.exists(handle)) begin
          error($sformatf("handle %h never came out", handle));
        end else if (outcomes[handle].reason != expected_reason[handle] ||
                     outcomes[handle].discard != (expected_reason[handle] != 0)) begin
          error($sformatf("handle %h queue %0d: %s with reason %0d, expected reason %0d", handle,
                          outcomes[handle].queue_id,
                          outcomes[handle].discard ? "discard" : "dequeue",
                          outcomes[handle].reason, expected_reason[handle]));
        end
      end
    endfunction

    task wait_posted();
      while (directed_done < directed_posted) @(sampled);
    endtask

    task send(int queue_id, int length, int precedence = 0);
      void'(post(queue_id, length, precedence));
      wait_posted();
    endtask

    task send_raw(bit [127:0] tdata);
      post_raw(tdata);
      wait_posted();
    endtask

    function void traffic(int rate_num, int rate_den, int queue_lo, int queue_hi, int len_kind);
      traffic_on = 1'b1;
      traffic_num = rate_num;
      traffic_den = rate_den;
      traffic_lo = queue_lo;
      traffic_hi = queue_hi;
      traffic_len_kind = len_kind;
      traffic_credit = 0;
      traffic_last_queue = -1;
    endfunction

    function void traffic_trains(int stay_percent);
      traffic_stay_percent = stay_percent;
    endfunction

    function void traffic_stop();
      traffic_on = 1'b0;
    endfunction

    // MAC
    function void set_pool(int port, int bytes);
      pool[port] = bytes;
    endfunction

    function void set_drain(int port, int num, int den);
      drain_num[port] = num;
      drain_den[port] = den;
    endfunction

    function void set_credit_latency(int cycles);
      credit_latency = cycles;
    endfunction

    // Credit beyond the pool, returned as soon as the bus allows.
    function void credit_return(int port, int bytes);
      while (bytes > 0) begin
        int chunk = (bytes > CreditReturnMax) ? CreditReturnMax : bytes;
        schedule_return(cycle, port, chunk);
        bytes -= chunk;
      end
    endfunction

    function void set_pause(int port, int cls, bit value);
      pause_value[port][cls] = value;
      pause_auto_release[port][cls] = 0;
    endfunction

    function void pause_random(int toggle_ppm, int max_cycles);
      pause_toggle_ppm = toggle_ppm;
      pause_max_cycles = max_cycles;
    endfunction

    function void release_pauses();
      pause_toggle_ppm = 0;
      pause_value = '0;
      for (int p = 0; p < NumPorts; p++)
      for (int c = 0; c < ClassSlots; c++) pause_auto_release[p][c] = 0;
    endfunction

    // REGISTERS
    task apb_access(bit write, int addr, bit [31:0] wdata, bit [3:0] strobe,
                    output bit [31:0] rdata, output bit slverr);
      @(negedge vif.clk_i);
      vif.psel_i = 1'b1;
      vif.penable_i = 1'b0;
      vif.pwrite_i = write;
      vif.paddr_i = addr[ApbAddrWidth-1:0];
      vif.pwdata_i = wdata;
      vif.pstrb_i = write ? strobe : 4'b0;
      vif.pprot_i = '0;
      @(negedge vif.clk_i);
      vif.penable_i = 1'b1;
      apb_wait_states = 0;
      forever begin
        @(sampled);
        if (apb_ready_seen) break;
        apb_wait_states++;
      end
      rdata = apb_rdata_seen;
      slverr = apb_slverr_seen;
      apb_done_cycle = cycle;
      @(negedge vif.clk_i);
      vif.psel_i = 1'b0;
      vif.penable_i = 1'b0;
      if (write && !slverr) begin
        model.settle(cycle);
        model.reg_write(addr, wdata);
      end
    endtask

    task reg_write(int addr, bit [31:0] data, output bit slverr);
      bit [31:0] unused_data;
      apb_access(1'b1, addr, data, 4'hf, unused_data, slverr);
    endtask

    task reg_write_strobe(int addr, bit [31:0] data, bit [3:0] strobe, output bit slverr);
      bit [31:0] unused_data;
      apb_access(1'b1, addr, data, strobe, unused_data, slverr);
    endtask

    task reg_read(int addr, output bit [31:0] data, output bit slverr);
      apb_access(1'b0, addr, 32'b0, 4'h0, data, slverr);
    endtask

    task table_command(int table_id, int index, bit write, output int result);
      bit slverr;
      reg_write(reg_table_index, index, slverr);
      if (slverr) error("TABLE_INDEX write refused");
      reg_write(reg_table_cmd, (32'(table_id) & 32'hf) | (write ? table_cmd_write : 32'b0), slverr);
      if (slverr) begin
        result = TableCmdRefused;
        return;
      end
      table_wait(table_id, index, result);
    endtask

    task write_table_data(bit [127:0] data);
      bit slverr;
      for (int word = 0; word < 4; word++) begin
        reg_write(reg_table_data[word], data[32*word+:32], slverr);
        if (slverr) error($sformatf("TABLE_DATA%0d write refused", word));
      end
    endtask

    task read_table_data(output bit [127:0] data);
      bit slverr;
      for (int word = 0; word < 4; word++) begin
        reg_read(reg_table_data[word], data[32*word+:32], slverr);
        if (slverr) error($sformatf("TABLE_DATA%0d read refused", word));
      end
    endtask

    task table_write(int table_id, int index, bit [127:0] data, output int result);
      write_table_data(data);
      table_command(table_id, index, 1'b1, result);
      if (result != 0) return;
      model.settle(cycle);
      model.table_write(table_id, index, data);
      if (table_id == int'(TablePort) && index < NumPorts) pause_enable[index] = data[7:0];
    endtask

    task table_read(int table_id, int index, output bit [127:0] data, output int result);
      table_command(table_id, index, 1'b0, result);
      read_table_data(data);
    endtask

    // SHAPERS
    // Rate field for a rate in bit/s at the TICK in effect, by the rule of the
    // interface specification: x bytes per tick, E = floor(log2 x) + 13 and
    // M = round(x * 2^(24 - E)), with a mantissa of 4,096 carried into E. A
    // rate of 0 gives the open field.
    function bit [16:0] shaper_rate_field(real bits_per_second);
      real per_tick = bits_per_second * real'(model.shaper.tick) / (8.0 * ClockHz);
      int exponent = 13;
      longint mantissa;
      if (bits_per_second <= 0.0) return '0;
      while (per_tick * (2.0 ** real'(24 - exponent)) >= 4096.0) exponent++;
      while (per_tick * (2.0 ** real'(24 - exponent)) < 2048.0) exponent--;
      mantissa = longint'(per_tick * (2.0 ** real'(24 - exponent)));  // rounds to nearest
      if (mantissa == 4096) begin
        mantissa = 2048;
        exponent++;
      end
      return {5'(exponent), 12'(mantissa)};
    endfunction

    function bit [127:0] shaper_entry(real cir_bps, real pir_bps, int cir_burst, int pir_burst);
      bit [127:0] data = '0;
      data[ShaperCirMantissaBit+:17] = shaper_rate_field(cir_bps);
      data[ShaperPirMantissaBit+:17] = shaper_rate_field(pir_bps);
      data[ShaperCbsBit+:ShaperBurstBits] = ShaperBurstBits'(cir_burst);
      data[ShaperPbsBit+:ShaperBurstBits] = ShaperBurstBits'(pir_burst);
      return data;
    endfunction

    task shaper_write(int index, real cir_bps, real pir_bps, int cir_burst, int pir_burst,
                      output int result);
      table_write(int'(TableShaper), index, shaper_entry(cir_bps, pir_bps, cir_burst, pir_burst),
                  result);
    endtask

    // COUNTERS
    task table_wait(int table_id, int index, output int result);
      bit slverr;
      bit [31:0] status;
      longint begin_cycle = cycle;
      forever begin
        reg_read(reg_table_status, status, slverr);
        if ((status & table_status_busy) == 0 && (status & table_status_done) != 0) break;
        if (cycle - begin_cycle > TableLimitCycles) begin
          error($sformatf("table %0d command on index %0d never finished", table_id, index));
          break;
        end
      end
      result = int'((status & table_status_result_mask) >> table_status_result_shift);
    endtask

    // Reads one counter row, with or without clear, and hands the value and
    // the cycles around its capture to the model.
    task counter_read(int table_id, int index, bit clear, output bit [127:0] data,
                      output int result);
      bit slverr;
      longint first;
      reg_write(reg_table_index, index, slverr);
      if (slverr) error("TABLE_INDEX write refused");
      reg_write(reg_table_cmd, (32'(table_id) & 32'hf) | (clear ? table_cmd_clear : 32'b0), slverr);
      if (slverr) begin
        result = TableCmdRefused;
        return;
      end
      first = apb_done_cycle;
      table_wait(table_id, index, result);
      read_table_data(data);
      if (result == 0) model.stats.on_read(table_id, index, first, apb_done_cycle, data, clear);
    endtask

    // Writes one counter row with the cycles around the command, so the
    // model can place the events that meet it.
    task counter_write(int table_id, int index, bit [127:0] data, output int result);
      bit slverr;
      longint first;
      write_table_data(data);
      reg_write(reg_table_index, index, slverr);
      if (slverr) error("TABLE_INDEX write refused");
      reg_write(reg_table_cmd, (32'(table_id) & 32'hf) | table_cmd_write, slverr);
      if (slverr) begin
        result = TableCmdRefused;
        return;
      end
      first = apb_done_cycle;
      table_wait(table_id, index, result);
      if (result == 0) model.stats.on_timed_write(table_id, index, first, apb_done_cycle, data);
    endtask

    // SHADOW BATCH
    task batch_stage(int table_id, int index, bit [127:0] data, output int result);
      bit slverr;
      write_table_data(data);
      reg_write(reg_table_index, index, slverr);
      if (slverr) error("TABLE_INDEX write refused");
      reg_write(reg_table_cmd, (32'(table_id) & 32'hf) | table_cmd_write | table_cmd_stage, slverr);
      if (slverr) begin
        result = TableCmdRefused;
        return;
      end
      table_wait(table_id, index, result);
      if (result == 0) model.stats.stage(table_id, index, data);
    endtask

    function int batch_field(bit [31:0] status, bit [31:0] mask, int shift);
      return int'((status & mask) >> shift);
    endfunction

    // Commits the staged entries and reads BATCH_STATUS back to back until the
    // commit ends. The model takes the batch at the first read that shows the
    // end, which is where the specification puts the change, and judges the
    // outcome once the commit has ended, because a tree-map check depends on
    // the decisions that finished inside it.
    task batch_commit(output int result, output int position, output int code, output bit slverr);
      bit [31:0] status;
      bit read_error;
      longint begin_cycle;
      longint commit_cycle;
      result = TableCmdRefused;
      position = 0;
      code = 0;
      reg_write(reg_batch_cmd, batch_cmd_commit, slverr);
      if (slverr) return;
      batch_busy_last = apb_done_cycle;
      commit_cycle = apb_done_cycle;
      begin_cycle = cycle;
      forever begin
        reg_read(reg_batch_status, status, read_error);
        if (read_error) error("BATCH_STATUS read refused");
        if ((status & batch_status_busy) != 0) begin
          batch_busy_last = apb_done_cycle;
          if ((status & batch_status_done) != 0)
            error($sformatf("BATCH_STATUS 0x%0h shows busy and done together", status));
        end else if ((status & batch_status_done) != 0) break;
        if (cycle - begin_cycle > TableLimitCycles) begin
          error("batch commit never finished");
          return;
        end
      end
      batch_free_first = apb_done_cycle;
      batch_status_last = status;
      model.stats.note_commit(commit_cycle, batch_free_first);
      result = batch_field(status, batch_status_result_mask, batch_status_result_shift);
      position = batch_field(status, batch_status_entry_mask, batch_status_entry_shift);
      code = batch_field(status, batch_status_code_mask, batch_status_code_shift);
      batch_commit_judge(status, result, position, code);
      model.stats.commit(result, position);
    endtask

    // Checks a finished commit against the model and the result rules.
    function void batch_commit_judge(bit [31:0] status, int result, int position, int code);
      string message = model.stats.check_commit(result, position, code);
      bit [7:0] unwritten = status[23:16];
      bit [7:0] expected_unwritten = '0;
      if (message != "") error(message);
      if (result == int'(BatchPartial)) error("commit ended with result 2, which the block never gives");
      for (int i = 0; i < 8; i++)
        if (result == int'(BatchRefused) && i < model.stats.staged.size() ||
            result == int'(BatchPartial) && i >= position && i < model.stats.staged.size())
          expected_unwritten[i] = 1'b1;
      if (unwritten != expected_unwritten)
        error($sformatf("BATCH_STATUS 0x%0h names entries 0x%0h not written, expected 0x%0h", status,
                        unwritten, expected_unwritten));
    endfunction

    // Table write that must succeed.
    task set_table(int table_id, int index, bit [127:0] data);
      int result;
      table_write(table_id, index, data, result);
      if (result != 0)
        error($sformatf("table %0d entry %0d write ended with result %0d", table_id, index, result));
    endtask

    task set_tick(int cycles);
      bit slverr;
      reg_write(register_value("TICK"), cycles, slverr);
      if (slverr) error("TICK write refused");
    endtask

    // Sets CONTROL, keeping the model's mirror in step.
    task set_control(bit enqueue, bit dequeue);
      bit slverr;
      reg_write(reg_control, (enqueue ? control_enqueue : 32'b0) |
                (dequeue ? control_dequeue : 32'b0), slverr);
      if (slverr) error("CONTROL write refused");
    endtask

    // END OF TEST
    task drain(int max_cycles);
      longint begin_cycle = cycle;
      while (outstanding.num() > 0 || model.queued() > 0 || beat_valid || directed.size() > 0)
      begin
        if (cycle - begin_cycle >= longint'(max_cycles)) begin
          error($sformatf(
              "drain timed out after %0d cycles: %0d handles outstanding, model holds %0d",
              max_cycles, outstanding.num(), model.queued()));
          return;
        end
        @(sampled);
      end
    endtask

    function int finish(string name);
      int shown = 0;
      if (outstanding.num() > 0) begin
        error($sformatf("%0d handles never came back", outstanding.num()));
        foreach (outstanding[handle]) begin
          if (shown++ == 8) break;
          $display("ENV ERROR   handle %h queue %0d length %0d taken in cycle %0d", handle,
                   outstanding[handle].queue_id, outstanding[handle].length,
                   outstanding[handle].cycle);
        end
      end
      model.final_check();
      model.report(name);
      return errors + model.errors;
    endfunction

  endclass

endpackage

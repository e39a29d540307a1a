package tu_model_pkg;
  import tu_pkg::*;

  import "DPI-C" function longint tu_regs_value(input string name);

  // Strict work older than this is visible to every decision that reaches the
  // output bus after it. It covers the intake FIFO, the enqueue stages and the
  // decisions in flight.
  localparam longint StrictWindow = 48;
  localparam longint PauseWindow = 16;
  localparam longint ControlWindow = 32;  // a CONTROL write reaches intake and S1
  localparam longint InFlight = 5;  // decisions between the group choice and the list apply
  localparam int ShallowBacklog = 8;  // descriptors in the intake FIFO and enqueue stages
  localparam int MaxReported = 20;  // error lines printed per kind
  localparam int MaxSiblings = 64;  // children compared per parent
  localparam longint Never = 64'sh3fff_ffff_ffff_ffff;

  // A beat taken this many cycles before a BATCH_CMD write has left the intake
  // FIFO before the commit holds it (four beats ahead and the first slot),
  // and a wheel return or activation due this long after the write is held.
  localparam longint IntakeCycles = 24;
  localparam longint HoldCycles = 16;
  localparam longint PauseSettleCycles = 64;  // a pause change reaches every list

  // DESCRIPTOR RECORDS
  typedef struct {
    longint    seq;
    bit [31:0] handle;
    longint    length;
    int        queue_id;
    int        group;
    int        port;
    int        color;
    int        reason;           // predicted at accept: none, bad format or queue off
    longint    accepted;
    int        profile_version;
    longint    bytes_ahead;      // bytes of its own queue ahead of it
  } desc_t;

  typedef desc_t desc_q_t[$];

  typedef struct {
    longint seq;
    int     queue_id;
    longint accepted;
  } strict_entry_t;

  typedef strict_entry_t strict_q_t[$];

  typedef struct {
    longint    cycle;
    int        port;
    bit [31:0] handle;
    int        length;
    int        queue_id;
    bit        discard;
    int        reason;
  } trace_t;

  typedef struct {
    longint wait_cycles;
    longint bytes_ahead;
  } wait_sample_t;

  typedef wait_sample_t wait_sample_q_t[$];

  // DRR SHARE CHECK
  // Service of the children of one parent, in quanta. For two children that
  // stay backlogged over an interval, DRR keeps the difference of their service
  // within a few quanta plus the deficits that can be carried in and out.
  // verilator lint_off DECLFILENAME
  // The share checker is only used by the model, so it is kept in its package.
  class tu_drr_check;
    // verilator lint_on DECLFILENAME
    string  level;
    int     parent;
    longint epoch;
    longint entries;
    bit     active  [int];
    real    served  [int];
    real    base    [int] [int];
    longint started [int];
    longint longest [int];
    int     quantum_of [int];

    function new(string level_name, int parent_index, longint start_epoch);
      level = level_name;
      parent = parent_index;
      epoch = start_epoch;
      entries = 0;
    endfunction

    function bit current(longint check_epoch);
      return epoch == check_epoch;
    endfunction

    function void restart(longint new_epoch);
      epoch = new_epoch;
      active.delete();
      base.delete();
      started.delete();
      longest.delete();
    endfunction

    function void note_length(int child, longint charge);
      if (!longest.exists(child) || longest[child] < charge) longest[child] = charge;
    endfunction

    function void enter(int child, int quantum);
      quantum_of[child] = quantum;
      if (active.exists(child) || active.size() >= MaxSiblings) return;
      if (!served.exists(child)) served[child] = 0.0;
      active[child] = 1'b1;
      entries++;
      started[child] = entries;
      base[child].delete();
      foreach (active[j]) base[child][j] = served[j];
    endfunction

    function void depart(int child);
      active.delete(child);
      base.delete(child);
      started.delete(child);
    endfunction

    // Returns a message when the child just served leads a sibling by more
    // than the bound, and restarts its interval so one fault is reported once.
    function string serve(int child, longint charge, int quantum, longint slack);
      real lead;
      real bound;
      real own_base;
      real other_base;
      string message;

      note_length(child, charge);
      quantum_of[child] = quantum;
      if (!served.exists(child)) served[child] = 0.0;
      served[child] += real'(charge) / real'(quantum);
      if (!active.exists(child)) return "";

      foreach (active[j]) begin
        if (j == child) continue;
        if (started[child] > started[j]) begin
          own_base   = base[child][child];
          other_base = base[child][j];
        end else begin
          own_base   = base[j][child];
          other_base = base[j][j];
        end
        lead = (served[child] - own_base) - (served[j] - other_base);
        bound = 4.0 + real'((InFlight + 1) * (longest[child] + slack)) / real'(quantum) +
            real'((InFlight + 1) * (longest.exists(j) ? longest[j] + slack : slack)) /
            real'(quantum_of[j]);
        if (lead > bound) begin
          message = $sformatf(
              "%s DRR under %0d: child %0d leads child %0d by %.2f quanta (bound %.2f)",
              level,
              parent,
              child,
              j,
              lead,
              bound
          );
          depart(child);
          enter(child, quantum);
          return message;
        end
      end
      return "";
    endfunction
  endclass

  `include "tu_model_stats.svh"
  `include "tu_model_shaper.svh"
  `include "tu_model_admit.svh"

  // REFERENCE MODEL
  class tu_model;
    int errors;
    int checks;
    int error_kinds[string];

    // sizes
    int num_queues;
    int num_classes;
    int num_subscribers;
    int num_groups;
    int num_ports;
    longint num_descriptors;
    longint max_length;

    // register offsets
    int reg_control;
    int reg_overhead;
    int reg_tick;

    tu_admit_model admit;

    // CONFIGURATION MIRROR
    bit     enqueue_enable;
    bit     dequeue_enable;
    longint control_since;
    bit     control_settle;
    longint overhead;
    longint tick_register;
    bit     queue_enable    [];
    int     profile_version [];
    int     class_quantum   [];
    bit     [7:0] strict_mask[];  // per subscriber
    int     subscriber_quantum[];
    bit     subscriber_strict [];
    int     group_quantum     [];
    bit     group_strict      [];
    int     subscriber_group  [];
    int     group_port        [];
    bit     subscriber_used   [];  // had a descriptor since reset
    bit     group_used        [];
    bit     [7:0] pause_enable[];
    bit     port_enable       [];
    int     strict_configs;  // subscribers and groups with any strict setting

    // PORT STATE
    longint credit[];
    bit     [7:0] pause_in[];
    longint paused_since[];  // per port and class, Never while not paused
    longint free_since[];  // per port and class, when the pause last ended
    bit     pause_settle[];  // enable changed, stamp at the next event

    // DESCRIPTORS IN FLIGHT
    longint      now_cycle;
    longint      next_seq;
    desc_q_t     fifo[];  // per queue, predicted admitted
    desc_t       expected_drops[$];
    longint      queue_bytes[];
    int          group_backlog[];  // per group and class
    bit          held_seq[longint];
    longint      held;
    strict_q_t   strict_list[];  // per port and class
    longint      strict_flagged[];
    longint      class_flagged[int];
    longint      dequeues_total;
    longint      drops_total;

    // POLICY CHECKS
    bit          policy_enable;
    longint      policy_since;
    bit          policy_settle;
    longint      global_epoch;
    longint      port_epoch[];
    tu_drr_check class_check[int];
    tu_drr_check subscriber_check[int];
    tu_drr_check group_check[int];
    tu_model_shaper shaper;
    bit          expect_drain;

    // MEASUREMENT
    longint      window_begin;
    longint      queue_bytes_out[];
    longint      queue_packets_out[];
    longint      queue_wait_max[];
    longint      queue_wait_sum[];
    longint      queue_empties[];  // dequeues that left their queue empty
    longint      subscriber_bytes_out[];
    longint      group_bytes_out[];
    longint      port_bytes_out[];
    longint      port_packets_out[];
    longint      accepted_total;
    longint      dequeued_total;
    longint      discarded_total;
    longint      reason_count[16];
    tu_model_stats stats;
    bit          trace_enable;
    trace_t      trace[$];
    bit          wait_watch[int];
    wait_sample_q_t wait_samples[int];

    function new();
      configure(TuProductCfg);
    endfunction

    // verilator lint_off UNUSEDSIGNAL
    // Meter and FIFO sizes play no part in the model.
    function void configure(tu_cfg_t cfg);
      // verilator lint_on UNUSEDSIGNAL
      num_queues = int'(cfg.NumQueues);
      num_classes = int'(cfg.NumClasses);
      num_subscribers = int'(cfg.NumSubscribers);
      num_groups = int'(cfg.NumGroups);
      num_ports = int'(cfg.NumPorts);
      num_descriptors = longint'(cfg.NumDescriptors);
      max_length = longint'(cfg.MaxPacketBytes);
      reg_control = int'(tu_regs_value("CONTROL"));
      reg_overhead = int'(tu_regs_value("OVERHEAD"));
      reg_tick = int'(tu_regs_value("TICK"));
      shaper = new(num_subscribers, num_groups, num_ports);
      admit = new(num_queues, num_ports, NumMeters, num_descriptors);

      queue_enable = new[num_queues];
      profile_version = new[num_queues];
      class_quantum = new[num_queues];
      strict_mask = new[num_subscribers];
      subscriber_quantum = new[num_subscribers];
      subscriber_strict = new[num_subscribers];
      group_quantum = new[num_groups];
      group_strict = new[num_groups];
      subscriber_group = new[num_subscribers];
      group_port = new[num_groups];
      subscriber_used = new[num_subscribers];
      group_used = new[num_groups];
      pause_enable = new[num_ports];
      port_enable = new[num_ports];
      credit = new[num_ports];
      pause_in = new[num_ports];
      paused_since = new[num_ports * ClassSlots];
      free_since = new[num_ports * ClassSlots];
      pause_settle = new[num_ports];
      fifo = new[num_queues];
      queue_bytes = new[num_queues];
      group_backlog = new[num_groups * ClassSlots];
      strict_list = new[num_ports * ClassSlots];
      strict_flagged = new[num_ports * ClassSlots];
      port_epoch = new[num_ports];
      queue_bytes_out = new[num_queues];
      queue_packets_out = new[num_queues];
      queue_wait_max = new[num_queues];
      queue_wait_sum = new[num_queues];
      queue_empties = new[num_queues];
      subscriber_bytes_out = new[num_subscribers];
      group_bytes_out = new[num_groups];
      port_bytes_out = new[num_ports];
      port_packets_out = new[num_ports];

      errors = 0;
      checks = 0;
      accepted_total = 0;
      dequeued_total = 0;
      discarded_total = 0;
      expect_drain = 1'b0;
      trace_enable = 1'b0;
      policy_enable = 1'b1;
      global_epoch = 0;
      next_seq = 0;
      stats = new(this, num_queues);
      on_reset(0);
    endfunction

    // ERRORS
    // Up to MaxReported lines are printed for each kind of error, so a flood of
    // one kind does not hide the first of another.
    function void fail(string kind, string message);
      errors++;
      if (!error_kinds.exists(kind)) error_kinds[kind] = 0;
      error_kinds[kind]++;
      if (error_kinds[kind] <= MaxReported)
        $display("MODEL ERROR cycle %0d: %s", now_cycle, message);
      else if (error_kinds[kind] == MaxReported + 1)
        $display("MODEL ERROR cycle %0d: further %s errors not printed", now_cycle, kind);
    endfunction

    // TREE
    function int subscriber_of_queue(int queue_id);
      return queue_id / num_classes;
    endfunction

    function int class_of_queue(int queue_id);
      return queue_id % num_classes;
    endfunction

    function int group_of_queue(int queue_id);
      return subscriber_group[subscriber_of_queue(queue_id)];
    endfunction

    function int port_of_queue(int queue_id);
      return group_port[group_of_queue(queue_id)];
    endfunction

    function bit class_is_strict(int queue_id);
      return strict_mask[subscriber_of_queue(queue_id)][class_of_queue(queue_id)];
    endfunction

    function bit strict_work(int queue_id);
      int subscriber = subscriber_of_queue(queue_id);
      return class_is_strict(queue_id) || subscriber_strict[subscriber] ||
          group_strict[subscriber_group[subscriber]];
    endfunction

    function bit subscriber_has_strict(int subscriber);
      return strict_mask[subscriber] != 0 || subscriber_strict[subscriber];
    endfunction

    function void count_strict_configs();
      strict_configs = 0;
      for (int s = 0; s < num_subscribers; s++) if (subscriber_has_strict(s)) strict_configs++;
      for (int g = 0; g < num_groups; g++) if (group_strict[g]) strict_configs++;
    endfunction

    // PAUSE
    function bit paused(int port, int class_id);
      bit [7:0] mask = pause_in[port] & pause_enable[port];
      return ((mask >> class_id) & 8'd1) != 0;
    endfunction

    // A class counts as unpaused for the policy checks once it has been free
    // for the strict window.
    function bit free_for_window(int port, int class_id, longint cycle);
      int index = port * ClassSlots + class_id;
      return !paused(port, class_id) && free_since[index] + StrictWindow <= cycle;
    endfunction

    function void settle(longint cycle);
      now_cycle = cycle;
      admit.advance(cycle);
      if (control_settle) begin
        control_since  = cycle;
        control_settle = 1'b0;
      end
      if (policy_settle) begin
        policy_since  = cycle;
        policy_settle = 1'b0;
      end
      for (int p = 0; p < num_ports; p++) begin
        if (!pause_settle[p]) continue;
        pause_settle[p] = 1'b0;
        for (int c = 0; c < ClassSlots; c++) begin
          int index = p * ClassSlots + c;
          if (paused(p, c) && paused_since[index] == Never) paused_since[index] = cycle;
          if (!paused(p, c) && paused_since[index] != Never) begin
            paused_since[index] = Never;
            free_since[index]   = cycle;
          end
        end
      end
    endfunction

    function void policy_changed();
      global_epoch++;
      policy_settle = 1'b1;
      policy_since  = Never;
    endfunction

    // Lets a test hold the policy checks around a change it makes in mid
    // traffic. Conservation, order, credit and pause stay checked.
    function void set_policy_checks(bit enable);
      policy_enable = enable;
      policy_changed();
    endfunction

    // RESET
    function void on_release(longint cycle);
      admit.release_reset(cycle);
    endfunction

    function void on_reset(longint cycle);
      now_cycle = cycle;
      if (admit != null) admit.reset(cycle);
      enqueue_enable = 1'b1;
      dequeue_enable = 1'b1;
      control_since = cycle;
      control_settle = 1'b0;
      overhead = 20;
      tick_register = ShaperTickReset;
      for (int q = 0; q < num_queues; q++) begin
        queue_enable[q] = 1'b1;
        profile_version[q]++;
        class_quantum[q] = 1536;
        fifo[q].delete();
        queue_bytes[q] = 0;
      end
      for (int s = 0; s < num_subscribers; s++) begin
        strict_mask[s] = '0;
        subscriber_quantum[s] = 16384;
        subscriber_strict[s] = 1'b0;
        subscriber_group[s] = s / 8;
        subscriber_used[s] = 1'b0;
      end
      shaper.reset(cycle);
      for (int g = 0; g < num_groups; g++) begin
        group_quantum[g] = 16384;
        group_strict[g] = 1'b0;
        group_port[g] = g % 16;
        group_used[g] = 1'b0;
      end
      for (int p = 0; p < num_ports; p++) begin
        pause_enable[p] = 8'hff;
        port_enable[p] = 1'b1;
        credit[p] = 0;
        pause_in[p] = '0;
        pause_settle[p] = 1'b0;
        port_epoch[p]++;
      end
      for (int i = 0; i < num_ports * ClassSlots; i++) begin
        paused_since[i] = Never;
        free_since[i] = -StrictWindow;
        strict_list[i].delete();
        strict_flagged[i] = -1;
      end
      for (int i = 0; i < num_groups * ClassSlots; i++) group_backlog[i] = 0;
      strict_configs = 0;
      expected_drops.delete();
      held_seq.delete();
      class_flagged.delete();
      held = 0;
      dequeues_total = 0;
      drops_total = 0;
      class_check.delete();
      subscriber_check.delete();
      group_check.delete();
      global_epoch++;
      policy_settle = 1'b0;
      policy_since = cycle;
      stats.on_reset();
      window_start();
    endfunction

    // CONFIGURATION MIRROR
    // verilator lint_off UNUSEDSIGNAL
    // Only the fields that the model mirrors are read from a written word.
    function void reg_write(int addr, bit [31:0] data);
      // verilator lint_on UNUSEDSIGNAL
      if (addr == reg_control) begin
        enqueue_enable = data[0];
        dequeue_enable = data[1];
        control_settle = 1'b1;
        control_since  = Never;
      end else if (addr == reg_overhead) begin
        overhead = longint'($signed(data[7:0]));
        policy_changed();
      end else if (addr == reg_tick) begin
        tick_register = longint'(data[15:0]);
        shaper.set_tick(longint'(data[15:0]));
        admit.settle_before_write(now_cycle);
        admit.set_tick(now_cycle, int'(data[15:0]));
      end
    endfunction

    // verilator lint_off UNUSEDSIGNAL
    function void table_write(int table_id, int index, bit [127:0] data);
      // verilator lint_on UNUSEDSIGNAL
      admit.settle_before_write(now_cycle);
      case (table_id)
        int'(TableQueueProfile): begin
          queue_enable[index] = data[21];
          profile_version[index]++;
          admit.queue_profile(index, data);
        end
        TableMeterId: admit.meter_write(now_cycle, index, data);
        TableThresholdId: admit.threshold_write(index, data);
        TableWredId: admit.wred_write(index, data);
        int'(TableClass): begin
          int subscriber = subscriber_of_queue(index);
          class_quantum[index] = int'(data[16:0]);
          strict_mask[subscriber][class_of_queue(index)] = data[17];
          count_strict_configs();
          policy_changed();
        end
        int'(TableSubscriberNode): begin
          subscriber_quantum[index] = int'(data[19:0]);
          subscriber_strict[index] = data[20];
          count_strict_configs();
          policy_changed();
        end
        int'(TableGroupNode): begin
          group_quantum[index] = int'(data[19:0]);
          group_strict[index] = data[20];
          count_strict_configs();
          policy_changed();
        end
        int'(TableSubscriberMap): begin
          subscriber_group[index] = int'(data[8:0]);
          policy_changed();
        end
        int'(TableGroupMap): begin
          group_port[index] = int'(data[3:0]);
          policy_changed();
        end
        int'(TableShaper): begin
          shaper.write_entry(index, now_cycle, data);
          policy_changed();
        end
        int'(TablePort): begin
          pause_enable[index] = data[7:0];
          port_enable[index] = data[8];
          pause_settle[index] = 1'b1;
          port_epoch[index]++;
          policy_changed();
        end
        int'(TableQueueCounter), int'(TableDropCounter): stats.on_write(table_id, index, data);
        default: ;
      endcase
    endfunction

    // BACKLOG
    // A child takes part in the share checks only while it holds more than a
    // shallow backlog, because the last few descriptors taken may still be in
    // the enqueue stages, where the block cannot see them yet.
    function bit class_deep(int queue_id);
      return fifo[queue_id].size() > ShallowBacklog;
    endfunction

    function bit subscriber_deep(int subscriber, int port);
      int depth = 0;
      for (int c = 0; c < num_classes; c++)
        if (!paused(port, c)) depth += fifo[subscriber*num_classes+c].size();
      return depth > ShallowBacklog;
    endfunction

    function bit group_deep(int group, int port);
      int depth = 0;
      for (int c = 0; c < num_classes; c++)
        if (!paused(port, c)) depth += group_backlog[group*ClassSlots+c];
      return depth > ShallowBacklog;
    endfunction

    function longint epoch_of(int port);
      return (global_epoch << 24) + port_epoch[port];
    endfunction

    function tu_drr_check class_share(int subscriber, int port);
      if (!class_check.exists(subscriber))
        class_check[subscriber] = new("class", subscriber, epoch_of(port));
      else if (!class_check[subscriber].current(epoch_of(port)))
        class_check[subscriber].restart(epoch_of(port));
      return class_check[subscriber];
    endfunction

    function tu_drr_check subscriber_share(int group, int port);
      if (!subscriber_check.exists(group))
        subscriber_check[group] = new("subscriber", group, epoch_of(port));
      else if (!subscriber_check[group].current(epoch_of(port)))
        subscriber_check[group].restart(epoch_of(port));
      return subscriber_check[group];
    endfunction

    function tu_drr_check group_share(int port);
      if (!group_check.exists(port)) group_check[port] = new("group", port, epoch_of(port));
      else if (!group_check[port].current(epoch_of(port)))
        group_check[port].restart(epoch_of(port));
      return group_check[port];
    endfunction

    // Which levels take part in the DRR share checks. Strict service may or
    // may not be charged to a node deficit, so subtrees with any strict
    // setting are left out of the node-level checks.
    function bit node_checked(int subscriber);
      return !subscriber_has_strict(subscriber) && !group_strict[subscriber_group[subscriber]] &&
          !shaper.shaped[shaper.subscriber_node(subscriber)];
    endfunction

    // A shaped group is left out of its port's share check.
    function bit group_checked(int group);
      return strict_configs == 0 && !shaper.shaped[shaper.group_node(group)];
    endfunction

    function void check_shapers(desc_t record);
      longint bytes = record.length + overhead;
      int subscriber = subscriber_of_queue(record.queue_id);
      string message;
      checks += 3;
      message = shaper.charge(shaper.subscriber_node(subscriber), now_cycle, bytes);
      if (message != "") fail("shaper", message);
      message = shaper.charge(shaper.group_node(record.group), now_cycle, bytes);
      if (message != "") fail("shaper", message);
      message = shaper.charge(shaper.port_node(record.port), now_cycle, bytes);
      if (message != "") fail("shaper", message);
    endfunction

    function void track_entries(desc_t record);
      int subscriber = subscriber_of_queue(record.queue_id);
      int class_id = class_of_queue(record.queue_id);
      int port = record.port;
      tu_drr_check share;

      if (!policy_enable || paused(port, class_id)) return;

      if (!class_is_strict(record.queue_id)) begin
        share = class_share(subscriber, port);
        share.note_length(class_id, record.length);
        if (class_deep(record.queue_id)) share.enter(class_id, class_quantum[record.queue_id]);
      end
      if (node_checked(subscriber)) begin
        share = subscriber_share(record.group, port);
        share.note_length(subscriber, record.length + overhead);
        if (subscriber_deep(subscriber, port))
          share.enter(subscriber, subscriber_quantum[subscriber]);
        if (group_checked(record.group)) begin
          share = group_share(port);
          share.note_length(record.group, record.length + overhead);
          if (group_deep(record.group, port))
            share.enter(record.group, group_quantum[record.group]);
        end
      end
    endfunction

    // ENQUEUE
    // verilator lint_off UNUSEDSIGNAL
    // Bits 127 to 66 of a descriptor are reserved and ignored.
    function void on_accept(longint cycle, bit [127:0] tdata);
      // verilator lint_on UNUSEDSIGNAL
      desc_t record;
      int    queue_id;
      bit    bad_queue;

      settle(cycle);
      accepted_total++;
      checks++;
      if (!enqueue_enable && control_since + ControlWindow <= cycle)
        fail("control", "descriptor taken while enqueue is disabled");
      queue_id = int'(tdata[63:48]);
      bad_queue = queue_id >= num_queues;

      record.seq = next_seq++;
      record.handle = tdata[31:0];
      record.length = longint'(tdata[47:32]);
      record.queue_id = queue_id;
      record.color = tdata[65] ? 2 : int'(tdata[64]);
      record.accepted = cycle;
      record.group = bad_queue ? 0 : group_of_queue(queue_id);
      record.port = bad_queue ? 0 : port_of_queue(queue_id);
      record.profile_version = bad_queue ? 0 : profile_version[queue_id];
      record.bytes_ahead = bad_queue ? 0 : queue_bytes[queue_id];

      if (bad_queue || record.length == 0 || record.length > max_length) record.reason = 1;
      else if (!queue_enable[queue_id]) record.reason = 2;
      else record.reason = 0;
      admit.on_taken(cycle, record.seq, queue_id, record.port, record.length, int'(tdata[65:64]),
                     record.reason == 0);

      if (record.reason != 0) begin
        expected_drops.push_back(record);
        return;
      end

      fifo[queue_id].push_back(record);
      subscriber_used[subscriber_of_queue(queue_id)] = 1'b1;
      group_used[record.group] = 1'b1;
      queue_bytes[queue_id] += record.length;
      group_backlog[record.group*ClassSlots+class_of_queue(queue_id)]++;
      held_seq[record.seq] = 1'b1;
      held++;
      if (strict_work(queue_id))
        strict_list[record.port*ClassSlots+class_of_queue(queue_id)].push_back(
            '{seq: record.seq, queue_id: queue_id, accepted: cycle}
        );
      track_entries(record);
    endfunction

    // OUTPUT
    function bit find_expected_drop(bit [31:0] handle, int queue_id, output desc_t record);
      foreach (expected_drops[i]) begin
        if (expected_drops[i].handle == handle && expected_drops[i].queue_id == queue_id) begin
          record = expected_drops[i];
          expected_drops.delete(i);
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function bit find_queued(bit [31:0] handle, int queue_id, bit from_back, output desc_t record);
      int size;
      if (queue_id >= num_queues) return 1'b0;
      size = fifo[queue_id].size();
      for (int n = 0; n < size; n++) begin
        int i = from_back ? size - 1 - n : n;
        if (fifo[queue_id][i].handle == handle) begin
          record = fifo[queue_id][i];
          fifo[queue_id].delete(i);
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void release_record(desc_t record);
      queue_bytes[record.queue_id] -= record.length;
      group_backlog[record.group*ClassSlots+class_of_queue(record.queue_id)]--;
      held_seq.delete(record.seq);
      held--;
    endfunction

    function void on_output(longint cycle, int port, bit [31:0] handle, int length, int queue_id,
                            int color, bit discard, int reason);
      desc_t record;
      bit    found;
      bit    was_queued;

      settle(cycle);
      if (trace_enable)
        trace.push_back(
            '{
                cycle: cycle,
                port: port,
                handle: handle,
                length: length,
                queue_id: queue_id,
                discard: discard,
                reason: reason
            }
        );

      // Find the descriptor. A dequeue must be the head of its queue.
      was_queued = 1'b0;
      if (discard) begin
        found = find_expected_drop(handle, queue_id, record);
        if (!found) begin
          found = find_queued(handle, queue_id, 1'b1, record);
          was_queued = found;
        end
      end else begin
        found = 1'b0;
        if (queue_id < num_queues && fifo[queue_id].size() > 0 &&
            fifo[queue_id][0].handle == handle) begin
          record = fifo[queue_id].pop_front();
          found = 1'b1;
          was_queued = 1'b1;
        end else if (find_queued(handle, queue_id, 1'b0, record)) begin
          fail("order", $sformatf(
               "queue %0d: handle %0h left ahead of handle %0h, which was taken before it",
               queue_id,
               handle,
               fifo[queue_id][0].handle
               ));
          found = 1'b1;
          was_queued = 1'b1;
        end else begin
          found = find_expected_drop(handle, queue_id, record);
        end
      end
      checks++;
      if (!found) begin
        fail("conservation", $sformatf(
             "%s of handle %0h queue %0d was never taken or has already left",
             discard ? "discard" : "dequeue",
             handle,
             queue_id
             ));
        return;
      end
      if (was_queued) begin
        release_record(record);
        admit.decide_through(cycle, record.seq);
      end

      // A group whose subscribers all wait on the wheel can move to another
      // port while it holds descriptors, which then leave on the new port.
      if (!discard && was_queued && port != record.port && port == port_of_queue(queue_id))
        record.port = port;

      // Fields as received
      checks += 3;
      if (longint'(length) != record.length)
        fail("field",
             $sformatf("handle %0h: length %0d, expected %0d", handle, length, record.length));
      if (admit.known(record.seq) ? !admit.color_possible(record.seq, color) : color != record.color)
        fail("field",
             $sformatf("handle %0h: color %0d, expected %0d", handle, color, record.color));
      if (port != record.port && !(queue_id < num_queues && port == port_of_queue(queue_id)))
        fail("field",
             $sformatf("handle %0h queue %0d: port %0d, expected %0d", handle, queue_id, port,
                       record.port));

      stats.on_outcome(record.accepted, cycle, queue_id, record.length, discard, reason);
      checks++;
      if (!discard) admit.forget_slot(record.seq);
      else if (!admit.discard_on_time(record.seq, cycle))
        fail("timing", $sformatf("handle %0h: discard not five cycles after its admission slot",
                                 handle));
      if (discard) on_discard(record, color, reason, was_queued);
      else on_dequeue(record, color, reason, was_queued);
      if (was_queued && !admit.on_out(cycle, record.seq, discard, color))
        fail("meter", $sformatf("handle %0h queue %0d: color %0d fits no tick of the earlier colors",
                                handle, queue_id, color));
    endfunction

    function void on_discard(desc_t record, int color, int reason, bit was_queued);
      bit profile_moved;
      discarded_total++;
      reason_count[reason[3:0]]++;
      profile_moved = record.queue_id < num_queues &&
          profile_version[record.queue_id] != record.profile_version;

      if (was_queued) begin
        drops_total++;
        forget_idle(record);
        checks++;
        if (reason == 2) begin
          if (!profile_moved)
            fail("admission",
                 $sformatf("handle %0h: dropped as queue %0d disabled, which is enabled",
                           record.handle, record.queue_id));
        end else if (!admit.outcome_ok(record.seq, color, reason)) begin
          fail("admission", $sformatf(
               "handle %0h queue %0d: dropped with reason %0d and color %0d, expected %s",
               record.handle,
               record.queue_id,
               reason,
               color,
               admit.describe(record.seq)
               ));
        end
      end else begin
        checks++;
        if (reason != record.reason && !(record.reason == 2 && profile_moved && reason == 4))
          fail("admission",
               $sformatf("handle %0h: drop reason %0d, expected %0d", record.handle, reason,
                         record.reason));
      end
    endfunction

    function void on_dequeue(desc_t record, int color, int reason, bit was_queued);
      longint wait_cycles = now_cycle - record.accepted;
      int     port = record.port;
      int     queue_id = record.queue_id;
      int     subscriber;
      int     class_id;

      dequeues_total++;
      dequeued_total++;
      checks += 3;
      if (!dequeue_enable && control_since + ControlWindow <= now_cycle)
        fail("control", $sformatf("handle %0h: dequeued while dequeue is disabled", record.handle));
      if (!port_enable[port] && policy_since != Never && policy_since + ControlWindow <= now_cycle)
        fail("control",
             $sformatf("handle %0h: dequeued on disabled port %0d", record.handle, port));
      if (reason != 0)
        fail("field", $sformatf("handle %0h: dequeue with reason %0d", record.handle, reason));
      if (!was_queued) begin
        checks++;
        if (record.reason != 2 || profile_version[queue_id] == record.profile_version)
          fail("admission",
               $sformatf("handle %0h: dequeued, expected a drop with reason %0d", record.handle,
                         record.reason));
        return;
      end

      // Admission and meter color
      checks++;
      if (!admit.outcome_ok(record.seq, color, 0))
        fail("admission", $sformatf(
             "handle %0h queue %0d: admitted with color %0d, expected %s",
             record.handle,
             queue_id,
             color,
             admit.describe(record.seq)
             ));

      // Credit
      checks++;
      if (credit[port] < record.length)
        fail("credit",
             $sformatf("port %0d: dequeue of %0d B with %0d B of credit", port, record.length,
                       credit[port]));
      credit[port] -= record.length;

      // Shapers on the path
      check_shapers(record);

      // Pause
      subscriber = subscriber_of_queue(queue_id);
      class_id   = class_of_queue(queue_id);
      checks++;
      if (paused_since[port*ClassSlots+class_id] + PauseWindow < now_cycle)
        fail("pause",
             $sformatf("port %0d class %0d: dequeue of queue %0d %0d cycles after the pause rose",
                       port, class_id, queue_id,
                       now_cycle - paused_since[port*ClassSlots+class_id]));

      // Measurements
      queue_bytes_out[queue_id] += record.length;
      queue_packets_out[queue_id]++;
      subscriber_bytes_out[subscriber] += record.length;
      group_bytes_out[record.group] += record.length;
      port_bytes_out[port] += record.length;
      port_packets_out[port]++;
      queue_wait_sum[queue_id] += wait_cycles;
      if (fifo[queue_id].size() == 0) queue_empties[queue_id]++;
      if (wait_cycles > queue_wait_max[queue_id]) queue_wait_max[queue_id] = wait_cycles;
      if (wait_watch.exists(queue_id))
        wait_samples[queue_id].push_back(
            '{wait_cycles: wait_cycles, bytes_ahead: record.bytes_ahead});

      if (policy_enable) begin
        check_strict(record);
        check_shares(record);
      end
    endfunction

    // STRICT PRIORITY
    function bit strict_pending(int index, longint cycle, output strict_entry_t entry);
      while (strict_list[index].size() > 0) begin
        entry = strict_list[index][0];
        if (held_seq.exists(entry.seq) && strict_work(entry.queue_id))
          return entry.accepted + StrictWindow < cycle && strict_unshaped(entry, index, cycle);
        void'(strict_list[index].pop_front());
      end
      return 1'b0;
    endfunction

    // A strict packet waiting for a PIR bucket on its path is not yet due, and
    // a spent node on the path may take the return lateness to come back.
    function bit strict_unshaped(strict_entry_t entry, int index, longint cycle);
      int subscriber = subscriber_of_queue(entry.queue_id);
      return shaper.path_open(subscriber, subscriber_group[subscriber], index / ClassSlots, cycle,
                              StrictWindow + ReturnCycles);
    endfunction

    function void check_strict(desc_t record);
      int            port = record.port;
      int            queue_id = record.queue_id;
      int            subscriber = subscriber_of_queue(queue_id);
      int            class_id = class_of_queue(queue_id);
      bit            own_strict = class_is_strict(queue_id);
      strict_entry_t entry;

      if (policy_since == Never || policy_since + StrictWindow > now_cycle) return;

      // Strict tier ahead of the others on the port
      if (!strict_work(queue_id)) begin
        for (int c = 0; c < num_classes; c++) begin
          int index = port * ClassSlots + c;
          if (!free_for_window(port, c, now_cycle)) continue;
          checks++;
          if (strict_pending(index, now_cycle, entry) && strict_flagged[index] != entry.seq) begin
            strict_flagged[index] = entry.seq;
            fail("strict", $sformatf(
                 "port %0d: queue %0d sent ahead of strict queue %0d, waiting for %0d cycles",
                 port,
                 queue_id,
                 entry.queue_id,
                 now_cycle - entry.accepted
                 ));
          end
        end
      end

      // Strict classes of the subscriber, the highest first
      for (int c = 0; c < num_classes; c++) begin
        int other = subscriber * num_classes + c;
        if (c == class_id || !strict_mask[subscriber][c]) continue;
        if (own_strict && c < class_id) continue;
        if (!free_for_window(port, c, now_cycle) || fifo[other].size() == 0) continue;
        checks++;
        if (fifo[other][0].accepted + StrictWindow < now_cycle &&
            !(class_flagged.exists(other) && class_flagged[other] == fifo[other][0].seq)) begin
          class_flagged[other] = fifo[other][0].seq;
          fail("strict", $sformatf(
               "subscriber %0d: class %0d sent ahead of strict class %0d, waiting for %0d cycles",
               subscriber,
               class_id,
               c,
               now_cycle - fifo[other][0].accepted
               ));
        end
      end
    endfunction

    // A descriptor dropped after the model counted it as backlog can leave its
    // queue empty, which ends its share intervals.
    function void forget_idle(desc_t record);
      int subscriber = subscriber_of_queue(record.queue_id);
      if (class_check.exists(subscriber) && !class_deep(record.queue_id))
        class_check[subscriber].depart(class_of_queue(record.queue_id));
      if (subscriber_check.exists(record.group) && !subscriber_deep(subscriber, record.port))
        subscriber_check[record.group].depart(subscriber);
      if (group_check.exists(record.port) && !group_deep(record.group, record.port))
        group_check[record.port].depart(record.group);
    endfunction

    // DRR SHARES
    function void check_shares(desc_t record);
      int          port = record.port;
      int          queue_id = record.queue_id;
      int          subscriber = subscriber_of_queue(queue_id);
      int          class_id = class_of_queue(queue_id);
      int          group = record.group;
      longint      charge = record.length + overhead;
      longint      slack = overhead > 0 ? overhead : 0;
      string       message;
      tu_drr_check share;

      if (policy_since == Never) return;

      if (!class_is_strict(queue_id)) begin
        share = class_share(subscriber, port);
        checks++;
        message = share.serve(class_id, record.length, class_quantum[queue_id], 0);
        if (message != "") fail("share", message);
        if (!class_deep(queue_id)) share.depart(class_id);
        else if (!paused(port, class_id)) share.enter(class_id, class_quantum[queue_id]);
      end

      if (!node_checked(subscriber)) return;

      share = subscriber_share(group, port);
      checks++;
      message = share.serve(subscriber, charge, subscriber_quantum[subscriber], slack);
      if (message != "") fail("share", message);
      if (subscriber_deep(subscriber, port))
        share.enter(subscriber, subscriber_quantum[subscriber]);
      else share.depart(subscriber);

      if (!group_checked(group)) return;

      share = group_share(port);
      checks++;
      message = share.serve(group, charge, group_quantum[group], slack);
      if (message != "") fail("share", message);
      if (group_deep(group, port)) share.enter(group, group_quantum[group]);
      else share.depart(group);
    endfunction

    // CREDIT AND PAUSE
    function void on_credit(longint cycle, int port, int bytes);
      settle(cycle);
      credit[port] += longint'(bytes);
      if (credit[port] > (1 << CreditWidth) - 1) credit[port] = (1 << CreditWidth) - 1;
    endfunction

    function void on_pause(longint cycle, bit [15:0][7:0] pause);
      settle(cycle);
      for (int p = 0; p < num_ports; p++) begin
        bit [7:0] earlier = pause_in[p] & pause_enable[p];
        bit [7:0] later = pause[p] & pause_enable[p];
        pause_in[p] = pause[p];
        if (earlier == later) continue;
        port_epoch[p]++;
        for (int c = 0; c < ClassSlots; c++) begin
          int index = p * ClassSlots + c;
          if (!earlier[c] && later[c]) paused_since[index] = cycle;
          if (earlier[c] && !later[c]) begin
            paused_since[index] = Never;
            free_since[index] = cycle;
          end
        end
      end
    endfunction

    // TREE-MAP CHECKS
    // A descriptor taken IntakeCycles before the commit is queued when the
    // checks run unless it has left the bus by the time the commit ends, since
    // no decision starts during a commit.
    function bit surely_backlogged(int subscriber, longint first, bit unpaused_only);
      int port = group_port[subscriber_group[subscriber]];
      for (int c = 0; c < num_classes; c++) begin
        int queue_id = subscriber * num_classes + c;
        int index = port * ClassSlots + c;
        if (fifo[queue_id].size() == 0 || fifo[queue_id][0].accepted + IntakeCycles > first)
          continue;
        if (!unpaused_only) return 1'b1;
        if (paused_since[index] == Never && free_since[index] + PauseSettleCycles <= first)
          return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit maybe_backlogged(int subscriber);
      for (int c = 0; c < num_classes; c++)
        if (fifo[subscriber*num_classes+c].size() > 0) return 1'b1;
      return 1'b0;
    endfunction

    // The node scheduler holds every insertion from shortly after the
    // BATCH_CMD write, so the lists that the checks see are those left by the
    // decisions already in flight. A subscriber is in a list of its group
    // while it has an unpaused backlog and does not wait on the wheel. A
    // subscriber that drained or was spent may keep a stale entry until it
    // is passed over, which the pins do not show.
    function tree_map_verdict_e tree_map_verdict(int table_id, int index, longint first);
      longint hold = first + HoldCycles;
      if (table_id == int'(TableSubscriberMap)) begin
        if (surely_backlogged(index, first, 1'b0)) return TreeMapBusy;
        if (!maybe_backlogged(index) && !subscriber_used[index]) return TreeMapFree;
        return TreeMapEither;
      end

      // A group is in a list of its port while it has a listed subscriber and
      // does not wait on the wheel itself.
      if (shaper.surely_waiting(shaper.group_node(index), hold)) return TreeMapFree;
      if (shaper.surely_positive(shaper.group_node(index), first))
        for (int s = 0; s < num_subscribers; s++)
          if (subscriber_group[s] == index && surely_backlogged(s, first, 1'b1) &&
              shaper.surely_positive(shaper.subscriber_node(s), first))
            return TreeMapBusy;
      if (!group_used[index]) return TreeMapFree;
      for (int s = 0; s < num_subscribers; s++) begin
        if (subscriber_group[s] != index) continue;
        if (shaper.surely_waiting(shaper.subscriber_node(s), hold)) continue;
        if (!maybe_backlogged(s) && !subscriber_used[s]) continue;
        return TreeMapEither;
      end
      return TreeMapFree;
    endfunction

    // QUERIES
    function longint tick_value();
      return tick_register;
    endfunction

    function int queued();
      return int'(held) + expected_drops.size();
    endfunction

    function void final_check();
      if (!expect_drain || queued() == 0) return;
      fail("conservation",
           $sformatf("%0d descriptors still inside at the end of the test", queued()));
      for (int q = 0; q < num_queues; q++)
        if (fifo[q].size() > 0)
          $display("MODEL queue %0d holds %0d descriptors, oldest taken at cycle %0d", q,
                   fifo[q].size(), fifo[q][0].accepted);
      foreach (expected_drops[i])
        $display("MODEL handle %0h queue %0d awaits its drop (reason %0d)",
                 expected_drops[i].handle, expected_drops[i].queue_id, expected_drops[i].reason);
    endfunction

    function void window_start();
      window_begin = now_cycle;
      for (int q = 0; q < num_queues; q++) begin
        queue_bytes_out[q] = 0;
        queue_packets_out[q] = 0;
        queue_wait_max[q] = 0;
        queue_wait_sum[q] = 0;
        queue_empties[q] = 0;
      end
      for (int s = 0; s < num_subscribers; s++) subscriber_bytes_out[s] = 0;
      for (int g = 0; g < num_groups; g++) group_bytes_out[g] = 0;
      for (int p = 0; p < num_ports; p++) begin
        port_bytes_out[p] = 0;
        port_packets_out[p] = 0;
      end
      foreach (wait_samples[q]) wait_samples[q].delete();
    endfunction

    function longint window_cycles();
      return now_cycle - window_begin;
    endfunction

    function longint bytes_out(int queue_id);
      return queue_bytes_out[queue_id];
    endfunction

    function longint packets_out(int queue_id);
      return queue_packets_out[queue_id];
    endfunction

    function longint subscriber_bytes(int subscriber);
      return subscriber_bytes_out[subscriber];
    endfunction

    function longint group_bytes(int group);
      return group_bytes_out[group];
    endfunction

    function longint port_bytes(int port);
      return port_bytes_out[port];
    endfunction

    function longint port_packets(int port);
      return port_packets_out[port];
    endfunction

    function longint empties(int queue_id);
      return queue_empties[queue_id];
    endfunction

    function longint max_wait(int queue_id);
      return queue_wait_max[queue_id];
    endfunction

    function real mean_wait(int queue_id);
      return queue_packets_out[queue_id] == 0 ? 0.0 :
          real'(queue_wait_sum[queue_id]) / real'(queue_packets_out[queue_id]);
    endfunction

    function longint queue_backlog(int queue_id);
      return longint'(fifo[queue_id].size());
    endfunction

    function void watch_wait(int queue_id);
      wait_watch[queue_id] = 1'b1;
      wait_samples[queue_id].delete();
    endfunction

    function void report(string name);
      $display("MODEL %s: %0d taken, %0d dequeued, %0d discarded, %0d inside", name,
               accepted_total, dequeued_total, discarded_total, queued());
      $display("MODEL %s: %0d checks, %0d errors", name, checks, errors);
      $display("MODEL %s: %0d admission decisions, %0d of them open to more than one outcome", name,
               admit.decided_total, admit.ambiguous);
      if (admit.dropped_guesses != 0)
        $display("MODEL %s: %0d meter states dropped past the limit of %0d", name,
                 admit.dropped_guesses, MaxGuesses);
      foreach (error_kinds[kind])
        $display("MODEL %s: %0d %s errors", name, error_kinds[kind], kind);
      for (int r = 1; r < 16; r++)
        if (reason_count[r] != 0)
          $display("MODEL %s: %0d drops with reason %0d", name, reason_count[r], r);
      for (int p = 0; p < num_ports; p++)
        if (port_packets_out[p] != 0)
          $display("MODEL %s: port %0d sent %0d packets, %0d bytes in %0d cycles", name, p,
                   port_packets_out[p], port_bytes_out[p], window_cycles());
    endfunction
  endclass

endpackage

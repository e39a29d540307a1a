// STATISTICS AND SHADOW BATCH
typedef class tu_model;
typedef class tu_model_shaper;
typedef class tu_admit_model;
typedef class tu_meter_guess;

localparam longint CountWindow = 32;  // a beat taken this long before a counter command precedes it
localparam longint CommitSlack = 8;  // commit end to the first admission of a held beat, at most

typedef struct {
  longint first;
  longint last;
} cycle_span_t;

// An event must be counted before a command that starts after its last
// cycle and after one that ends before its first cycle.
typedef struct {
  longint first;
  longint last;
  longint bytes;
} count_event_t;

typedef struct {
  longint    first;    // TABLE_CMD write
  longint    last;     // done seen in TABLE_STATUS
  bit [63:0] packets;
  bit [63:0] bytes;
  bit        clear;
  bit        write;    // a write command, with the value written
} count_read_t;

typedef struct {
  int         table_id;
  int         index;
  bit [127:0] data;
} staged_entry_t;

typedef enum int {
  BatchApplied = 0,
  BatchRefused = 1,  // a tree-map check failed, nothing written
  BatchPartial = 2   // an entry refused while writing, the others written
} batch_result_e;

typedef struct {
  int result;
  int position;
  int code;
} batch_outcome_t;

// What the model knows of a tree-map entry's check.
typedef enum int {
  TreeMapFree,
  TreeMapBusy,
  TreeMapEither
} tree_map_verdict_e;

typedef count_event_t count_event_q_t[$];
typedef count_read_t count_read_q_t[$];

class tu_model_stats;
  tu_model model;
  int num_queues;

  // Rows of the counter tables, keyed by table number times 2^20 plus index.
  count_event_q_t row_events[int];
  count_read_q_t row_reads[int];
  bit [63:0] row_base_packets[int];
  bit [63:0] row_base_bytes[int];
  bit row_touched[int];
  longint edge_events;  // events one cycle outside a read, where the side is fixed

  // Shadow batch
  staged_entry_t staged[$];
  batch_outcome_t last_allowed[$];  // outcomes allowed for the last commit checked
  cycle_span_t commits[$];
  bit commit_timed;  // note_commit gave the cycles of the commit being applied
  cycle_span_t commit_span;

  function new(tu_model owner, int queues);
    model = owner;
    num_queues = queues;
  endfunction

  function void on_reset();
    row_events.delete();
    row_reads.delete();
    row_base_packets.delete();
    row_base_bytes.delete();
    row_touched.delete();
    edge_events = 0;
    staged.delete();
    commits.delete();
    commit_timed = 1'b0;
  endfunction

  // ROWS
  function int key_of(int table_id, int index);
    return (table_id << TableIndexWidth) + index;
  endfunction

  function int queue_row(int queue_id, stat_kind_e kind);
    return int'(kind) * num_queues + queue_id;
  endfunction

  function void add_event(int table_id, int index, longint first, longint last, longint bytes);
    int key = key_of(table_id, index);
    row_events[key].push_back('{first: first, last: last, bytes: bytes});
    row_touched[key] = 1'b1;
  endfunction

  // EVENTS
  // Each event gets the last cycle of a command it must precede and the
  // first cycle after a command it must follow. A beat taken CountWindow
  // cycles before the command is counted before it, unless a batch commit
  // held it in between, and a descriptor on the bus is counted by then too.
  function longint counted_by(longint accepted);
    longint last = accepted + CountWindow - 1;
    foreach (commits[i])
    if (commits[i].first <= last && commits[i].last >= accepted)
      last = commits[i].last + CountWindow - 1;
    return last;
  endfunction

  function void on_outcome(longint accepted, longint cycle, int queue_id, longint length,
                           bit discard, int reason);
    longint last = counted_by(accepted);
    if (discard) begin
      if (cycle < last) last = cycle;
      add_event(int'(TableDropCounter), reason, cycle, last, length);
      if (queue_id < num_queues)
        add_event(int'(TableQueueCounter), queue_row(queue_id, StatDrop), cycle, last, length);
      return;
    end
    add_event(int'(TableQueueCounter), queue_row(queue_id, StatEnqueue), accepted, last, length);
    add_event(int'(TableQueueCounter), queue_row(queue_id, StatDequeue), cycle, cycle, length);
  endfunction

  // A commit holds intake, so every beat whose admission slot was predicted
  // after the commit began is admitted up to the length of the commit later.
  // The admission model's latest slots and discard times are moved by that
  // much, and its earliest ones are kept.
  function void note_commit(longint first, longint last);
    longint shift = last - first + CommitSlack;
    commits.push_back('{first: first, last: last});
    commit_timed = 1'b1;
    commit_span  = '{first: first, last: last};
    foreach (model.admit.slot[seq])
    if (model.admit.slot[seq][1] >= first) model.admit.slot[seq][1] += shift;
    if (model.admit.last_admit_hi >= first) model.admit.last_admit_hi += shift;
  endfunction

  // A write through table_write sets the row, and the test makes it only on
  // rows with no event in flight, so the history before it is dropped. A
  // write through counter_write may meet events and is placed like a read.
  function void on_timed_write(int table_id, int index, longint first, longint last,
                               bit [127:0] data);
    int key = key_of(table_id, index);
    row_reads[key].push_back('{first: first, last: last, packets: data[63:0],
                             bytes: data[127:64], clear: 1'b0, write: 1'b1});
    row_touched[key] = 1'b1;
  endfunction

  function void on_write(int table_id, int index, bit [127:0] data);
    int key = key_of(table_id, index);
    row_events.delete(key);
    row_reads.delete(key);
    row_base_packets[key] = data[63:0];
    row_base_bytes[key] = data[127:64];
    row_touched[key] = 1'b1;
  endfunction

  function void on_read(int table_id, int index, longint first, longint last, bit [127:0] data,
                        bit clear);
    int key = key_of(table_id, index);
    row_reads[key].push_back('{first: first, last: last, packets: data[63:0],
                             bytes: data[127:64], clear: clear, write: 1'b0});
  endfunction

  // CHECK
  // Every read of a row is checked against the events that must and may have
  // been counted since the last clear or write, on top of the value it left.
  // After the final read, which the test makes once traffic is over, the
  // values read with clear since the last write plus the final value must add
  // up exactly to the written value and the events after it. That sum is
  // skipped when an event may have fallen on either side of the last write.
  function void check_row(int table_id, int index);
    int key = key_of(table_id, index);
    bit [63:0] base_packets = row_base_packets.exists(key) ? row_base_packets[key] : '0;
    bit [63:0] base_bytes = row_base_bytes.exists(key) ? row_base_bytes[key] : '0;
    bit [63:0] period_packets = base_packets;
    bit [63:0] period_bytes = base_bytes;
    bit [63:0] cleared_packets = '0;
    bit [63:0] cleared_bytes = '0;
    bit [63:0] total_packets = '0;
    bit [63:0] total_bytes = '0;
    longint boundary_first = -Never;
    longint boundary_last = -Never;
    longint write_first = -Never;
    longint write_last = -Never;
    longint events_last = -Never;
    bit straddled = 1'b0;
    count_read_t final_read;
    string name = row_name(table_id, index);

    if (!row_reads.exists(key) || row_reads[key].size() == 0) begin
      model.fail("stats", $sformatf("%s was never read", name));
      return;
    end

    foreach (row_reads[key][k]) begin
      count_read_t read = row_reads[key][k];
      longint low_packets = 0;
      longint low_bytes = 0;
      longint high_packets = 0;
      longint high_bytes = 0;
      longint seen_packets = longint'(read.packets - period_packets);
      longint seen_bytes = longint'(read.bytes - period_bytes);

      if (read.write) begin
        period_packets = read.packets;
        period_bytes = read.bytes;
        base_packets = read.packets;
        base_bytes = read.bytes;
        cleared_packets = '0;
        cleared_bytes = '0;
        boundary_first = read.first;
        boundary_last = read.last;
        write_first = read.first;
        write_last = read.last;
        continue;
      end

      if (row_events.exists(key))
        foreach (row_events[key][i]) begin
          count_event_t event_entry = row_events[key][i];
          if (event_entry.last == read.first - 1 || event_entry.first == read.last + 1)
            edge_events++;
          if (event_entry.last < read.first && event_entry.first > boundary_last) begin
            low_packets++;
            low_bytes += event_entry.bytes;
          end
          if (event_entry.first <= read.last && event_entry.last >= boundary_first) begin
            high_packets++;
            high_bytes += event_entry.bytes;
          end
        end
      model.checks++;
      if (seen_packets < low_packets || seen_packets > high_packets ||
          seen_bytes < low_bytes || seen_bytes > high_bytes)
        model.fail("stats", $sformatf(
                   "%s read %0d (cycles %0d to %0d%s): %0d packets and %0d bytes counted, expected %0d to %0d packets and %0d to %0d bytes",
                   name,
                   k,
                   read.first,
                   read.last,
                   read.clear ? ", with clear" : "",
                   seen_packets,
                   seen_bytes,
                   low_packets,
                   high_packets,
                   low_bytes,
                   high_bytes
                   ));
      if (read.clear) begin
        cleared_packets += read.packets;
        cleared_bytes += read.bytes;
        period_packets = '0;
        period_bytes   = '0;
        boundary_first = read.first;
        boundary_last  = read.last;
      end
    end

    if (row_events.exists(key))
      foreach (row_events[key][i]) begin
        count_event_t event_entry = row_events[key][i];
        if (event_entry.last > events_last) events_last = event_entry.last;
        if (event_entry.first <= write_last && event_entry.last >= write_first) straddled = 1'b1;
        else if (event_entry.first > write_last) begin
          total_packets += 1;
          total_bytes += 64'(event_entry.bytes);
        end
      end
    final_read = row_reads[key][row_reads[key].size()-1];
    if (final_read.clear || final_read.write || final_read.first <= events_last) begin
      model.fail("stats", $sformatf("%s has no read after its last event", name));
      return;
    end
    if (straddled) return;
    model.checks++;
    if (cleared_packets + final_read.packets != base_packets + total_packets ||
        cleared_bytes + final_read.bytes != base_bytes + total_bytes)
      model.fail("stats", $sformatf(
                 "%s: %0d packets and %0d bytes read with clear, then %0d and %0d, for %0d and %0d counted from %0d and %0d",
                 name,
                 cleared_packets,
                 cleared_bytes,
                 final_read.packets,
                 final_read.bytes,
                 total_packets,
                 total_bytes,
                 base_packets,
                 base_bytes
                 ));
  endfunction

  function string row_name(int table_id, int index);
    if (table_id == int'(TableDropCounter)) return $sformatf("drop counter of reason %0d", index);
    return $sformatf(
        "%s counter of queue %0d",
        index < num_queues ? "enqueue" : index < 2 * num_queues ? "dequeue" : "drop",
        index % num_queues
    );
  endfunction

  // SHADOW BATCH
  // A stage for a table entry that the batch already holds replaces it in its
  // place, so the positions of the other entries stay.
  function void stage(int table_id, int index, bit [127:0] data);
    foreach (staged[i]) begin
      if (staged[i].table_id != table_id || staged[i].index != index) continue;
      staged[i].data = data;
      return;
    end
    staged.push_back('{table_id: table_id, index: index, data: data});
  endfunction

  function void discard_batch();
    staged.delete();
  endfunction

  // Outcomes of a commit that the specification allows. Entries are checked
  // in staging order and the first refusal ends the commit with result 1, so
  // every tree-map entry that the model cannot decide adds the outcome of its
  // refusal and lets the checks go on behind it. Result 2 is never allowed.
  function void predict_commit(longint first, ref batch_outcome_t allowed[$]);
    allowed.delete();
    foreach (staged[i]) begin
      bit either;
      int code = entry_check(staged[i], first, either);
      if (code == int'(TableOk)) continue;
      allowed.push_back('{result: int'(BatchRefused), position: i, code: code});
      if (!either) return;
    end
    allowed.push_back('{result: int'(BatchApplied), position: 0, code: 0});
  endfunction

  // Compares a commit's outcome with the allowed ones and returns a message
  // when it is not among them.
  function string check_commit(int result, int position, int code);
    batch_outcome_t allowed[$];
    string expected = "";
    longint first = commit_timed ? commit_span.first : model.now_cycle;
    predict_commit(first, allowed);
    last_allowed = allowed;
    foreach (allowed[i]) begin
      if (allowed[i].result == result && allowed[i].position == position &&
          allowed[i].code == code)
        return "";
      expected = {expected, i == 0 ? "" : " or ", $sformatf(
                  "%0d, %0d, %0d", allowed[i].result, allowed[i].position, allowed[i].code)};
    end
    return $sformatf("commit ended with result %0d entry %0d code %0d, model expects %s", result,
                     position, code, expected);
  endfunction

  // Result code that a single write of the entry would get at the check. A
  // tree-map entry that depends on timing the pins do not show sets either,
  // and its code is then the one of a refusal.
  function int entry_check(staged_entry_t entry, longint first, output bit either);
    bit [127:0] data = entry.data;
    either = 1'b0;
    case (entry.table_id)
      int'(TableClass):
      if (data[16:0] < 17'd64 || data[16:0] > 17'd65536) return int'(TableBadValue);
      int'(TableSubscriberNode), int'(TableGroupNode):
      if (longint'(data[19:0]) < model.max_length + model.overhead) return int'(TableBadValue);
      int'(TableQueueProfile): if (int'(data[19:8]) >= NumMeters) return int'(TableBadValue);
      TableMeterId: if (meter_bad(data)) return int'(TableBadValue);
      int'(TableShaper): if (shaper_bad(data)) return int'(TableBadValue);
      int'(TableSubscriberMap), int'(TableGroupMap): begin
        int verdict = model.tree_map_verdict(entry.table_id, entry.index, first);
        either = verdict == TreeMapEither;
        return verdict == TreeMapFree ? int'(TableOk) : int'(TableBusy);
      end
      default: ;
    endcase
    return int'(TableOk);
  endfunction

  // Meter limits at the TICK of the check, with 0 taken as 1.
  // verilator lint_off UNUSEDSIGNAL
  // Bits outside the meter fields are ignored by a write.
  function bit meter_bad(bit [127:0] data);
    // verilator lint_on UNUSEDSIGNAL
    longint tick = model.tick_value() == 0 ? 1 : model.tick_value();
    longint cir = longint'(data[31:0]);
    longint pir = longint'(data[63:32]);
    longint cbs = longint'(data[84:64]);
    longint pbs = longint'(data[116:96]);
    return cir * 50_000 < tick * (longint'(1) << 20) || pir > tick * 32_768_000 || pir < cir ||
        cbs < 1500 || cbs > 1_048_576 || pbs < 1500 || pbs > 1_048_576;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // The buckets and flags of a shaper entry are read only.
  function bit shaper_bad(bit [127:0] data);
    // verilator lint_on UNUSEDSIGNAL
    longint cbs = longint'(data[ShaperCbsBit+:ShaperBurstBits]);
    longint pbs = longint'(data[ShaperPbsBit+:ShaperBurstBits]);
    return shaper_rate_bad(data[ShaperCirMantissaBit+:17]) ||
        shaper_rate_bad(data[ShaperPirMantissaBit+:17]) || cbs < 1500 || cbs > 1_048_576 ||
        pbs < 1500 || pbs > 1_048_576;
  endfunction

  // A rate field is open at all zeros. Otherwise bit 11 of the mantissa must
  // be set and M x 2^(E + 8) must lie within the range at the TICK in force.
  function bit shaper_rate_bad(bit [16:0] field);
    longint mantissa = longint'(field[11:0]);
    longint exponent = longint'(field[16:12]);
    longint tick = model.tick_value() < ShaperTickMin ? ShaperTickMin : model.tick_value();
    real scaled = real'(mantissa) * (2.0 ** real'(exponent + 8));
    if (field == '0) return 1'b0;
    return !field[11] || scaled < real'(longint'(85_856) * tick) ||
        scaled > real'(64'd134_284_836_864 * tick);
  endfunction

  // Called when BATCH_STATUS shows the commit ended. Entries are written in
  // staging order, so a later entry for the same table entry wins. A commit
  // whose cycles are unknown is taken as one write at the current cycle.
  function void commit(int result, int position);
    longint first = commit_timed ? commit_span.first : model.now_cycle;
    longint last = commit_timed ? commit_span.last : model.now_cycle;
    if (last > model.now_cycle) model.settle(last);
    if (result != int'(BatchRefused))
      foreach (staged[i]) begin
        if (result == int'(BatchPartial) && i >= position) break;
        case (staged[i].table_id)
          int'(TableShaper): apply_shaper(staged[i].index, first, last, staged[i].data);
          TableMeterId: apply_meter(staged[i].index, first, last, staged[i].data);
          default: model.table_write(staged[i].table_id, staged[i].index, staged[i].data);
        endcase
      end
    staged.delete();
    commit_timed = 1'b0;
  endfunction

  // RATES IN A BATCH
  // The block writes a shaper entry at some cycle of the commit, settling the
  // buckets at the old rates up to then. The model settles at the old rates
  // up to the end of the commit and grants a rate increase from its start,
  // so it never holds a node to less than the block may have given it.
  function void apply_shaper(int node, longint first, longint last, bit [127:0] data);
    tu_model_shaper shaper = model.shaper;
    real old_cir = shaper.cir_rate[node];
    real old_pir = shaper.pir_rate[node];
    real early = real'(last - first - CommandCycles);
    model.table_write(int'(TableShaper), node, data);
    if (early > 0.0) shaper.grant_increase(node, old_cir, old_pir, early, last);
  endfunction

  // A meter entry is refilled at the old rates up to the tick of its write and
  // takes the new fields from there. That tick is somewhere in the commit, so
  // every kept meter state is split over each tick the commit spans, and the
  // colors seen later drop the states that disagree. Descriptors still inside
  // the block are decided first under the old entry, as for a single write.
  // verilator lint_off UNUSEDSIGNAL
  // Bits outside the meter fields are ignored by a write.
  function void apply_meter(int index, longint first, longint last, bit [127:0] data);
    // verilator lint_on UNUSEDSIGNAL
    tu_admit_model admit = model.admit;
    tu_meter_guess split[$];
    longint tick_first = admit.tick_lo(first);
    longint tick_last = admit.tick_hi(last);
    admit.settle_before_write(last);
    foreach (admit.guesses[index][g]) begin
      for (longint tick = tick_first; tick <= tick_last; tick++) begin
        tu_meter_guess child = admit.guesses[index][g].copy();
        int twin = -1;
        child.state = admit.refill(child.state, admit.meter_cfg[index], tick);
        foreach (split[k])
        if (twin < 0 && split[k].state.tc == child.state.tc &&
            split[k].state.tp == child.state.tp && split[k].state.last_tick == child.state.last_tick)
          twin = k;
        if (twin >= 0) begin
          foreach (child.color_of[seq]) split[twin].color_of[seq] |= child.color_of[seq];
        end else if (split.size() < MaxGuesses) begin
          split.push_back(child);
        end else begin
          admit.dropped_guesses++;
        end
      end
    end
    admit.guesses[index] = split;
    admit.meter_cfg[index] = '{
        cir: longint'(data[31:0]),
        pir: longint'(data[63:32]),
        cbs: longint'(data[84:64]),
        pbs: longint'(data[116:96]),
        aware: data[88],
        police: data[89]
    };
  endfunction

  // Rows that saw an event, a write or a read.
  function void touched_rows(int table_id, ref int rows[$]);
    rows.delete();
    foreach (row_touched[key])
    if ((key >> TableIndexWidth) == table_id) rows.push_back(key & ((1 << TableIndexWidth) - 1));
  endfunction
endclass

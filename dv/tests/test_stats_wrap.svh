task automatic test_stats_wrap(tu_env env);
  localparam int QueueId = 1234;
  localparam int Packets = 3;
  localparam int Drops = 2;
  localparam int DropLength = MaxPacketBytes + 1;
  bit [63:0] packets_near[3];
  bit [63:0] bytes_near[3];
  bit [63:0] expected_packets[3];
  bit [63:0] expected_bytes[3];
  bit [63:0] reason_packets;
  bit [63:0] reason_bytes;
  bit [127:0] data;
  int result;
  int kinds[3] = '{int'(StatEnqueue), int'(StatDequeue), int'(StatDrop)};
  int added_packets[3] = '{Packets, Packets, Drops};
  int added_bytes[3] = '{Packets * MinPacketBytes, Packets * MinPacketBytes, Drops * DropLength};

  env.set_cycle_limit(200_000);
  env.start();
  env.model.expect_drain = 1'b1;

  // PRELOAD
  // Each row stops a few events short of a carry out of bit 31 or a wrap of
  // all 64 bits, in packets and in bytes.
  packets_near = '{64'hFFFF_FFFE, 64'hFFFF_FFFF_FFFF_FFFE, 64'hFFFF_FFFF};
  bytes_near = '{64'hFFFF_FFC0, 64'hFFFF_FFFF_FFFF_FF81, 64'hFFFF_FFFF_FFFF_D000};
  reason_packets = 64'hFFFF_FFFF_FFFF_FFFF;
  reason_bytes = 64'hFFFF_FFFF;
  foreach (kinds[k]) begin
    env.table_write(int'(TableQueueCounter), env.model.stats.queue_row(
                    QueueId, stat_kind_e'(kinds[k])), {bytes_near[k], packets_near[k]}, result);
    if (result != 0) env.error($sformatf("counter write of kind %0d ended with %0d", k, result));
  end
  env.table_write(int'(TableDropCounter), int'(DropBadFormat), {reason_bytes, reason_packets},
                  result);
  if (result != 0) env.error($sformatf("drop counter write ended with %0d", result));

  // READ BACK BEFORE ANY EVENT
  foreach (kinds[k]) begin
    env.counter_read(int'(TableQueueCounter), env.model.stats.queue_row(
                     QueueId, stat_kind_e'(kinds[k])), 1'b0, data, result);
    if (result != 0 || data != {bytes_near[k], packets_near[k]})
      env.error($sformatf("kind %0d reads 0x%032h with result %0d after the write", k, data, result
                ));
  end

  // EVENTS ACROSS THE CARRY AND THE WRAP
  for (int i = 0; i < Packets; i++) void'(env.post(QueueId, MinPacketBytes));
  for (int i = 0; i < Drops; i++) void'(env.post(QueueId, DropLength));
  env.drain(20_000);

  // EXPECTED VALUES
  foreach (kinds[k]) begin
    expected_packets[k] = packets_near[k] + 64'(added_packets[k]);
    expected_bytes[k]   = bytes_near[k] + 64'(added_bytes[k]);
  end
  foreach (kinds[k]) begin
    env.counter_read(int'(TableQueueCounter), env.model.stats.queue_row(
                     QueueId, stat_kind_e'(kinds[k])), 1'b0, data, result);
    $display("RESULT stats_wrap_kind%0d packets 0x%016h bytes 0x%016h (target 0x%016h 0x%016h)", k,
             data[63:0], data[127:64], expected_packets[k], expected_bytes[k]);
    if (result != 0 || data != {expected_bytes[k], expected_packets[k]})
      env.error($sformatf(
                "kind %0d reads 0x%032h with result %0d, expected 0x%032h",
                k,
                data,
                result,
                {
                  expected_bytes[k], expected_packets[k]
                }
                ));
    env.model.stats.check_row(int'(TableQueueCounter), env.model.stats.queue_row(
                              QueueId, stat_kind_e'(kinds[k])));
  end
  env.counter_read(int'(TableDropCounter), int'(DropBadFormat), 1'b0, data, result);
  if (result != 0 || data != {reason_bytes + 64'(Drops * DropLength), reason_packets + 64'(Drops)})
    env.error($sformatf("bad-format counter reads 0x%032h with result %0d", data, result));
  env.model.stats.check_row(int'(TableDropCounter), int'(DropBadFormat));

  // CLEAR AFTER THE WRAP
  env.counter_read(int'(TableQueueCounter), env.model.stats.queue_row(QueueId, StatDequeue), 1'b1,
                   data, result);
  env.counter_read(int'(TableQueueCounter), env.model.stats.queue_row(QueueId, StatDequeue), 1'b0,
                   data, result);
  if (result != 0 || data != '0)
    env.error($sformatf("dequeue row reads 0x%032h after a read with clear", data));

  // RESET CLEARS EVERY COUNTER
  // The first read starts in the first cycle after the reset and waits for
  // the initialization sweep.
  env.reset_begin();
  env.wait_cycles(DefaultResetCycles);
  fork
    env.reset_end();
    env.counter_read(int'(TableQueueCounter), env.model.stats.queue_row(QueueId, StatEnqueue), 1'b1,
                     data, result);
  join
  if (result != 0 || data != '0)
    env.error($sformatf("enqueue row reads 0x%032h with result %0d after a reset", data, result));
  env.wait_ready();
  foreach (kinds[k]) begin
    env.counter_read(int'(TableQueueCounter), env.model.stats.queue_row(
                     QueueId, stat_kind_e'(kinds[k])), 1'b0, data, result);
    if (result != 0 || data != '0)
      env.error($sformatf("kind %0d reads 0x%032h after a reset", k, data));
  end
  env.counter_read(int'(TableDropCounter), int'(DropBadFormat), 1'b0, data, result);
  if (result != 0 || data != '0)
    env.error($sformatf("bad-format counter reads 0x%032h after a reset", data));
endtask

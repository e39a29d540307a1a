// The table 11 entries on the path of queue 9 (subscriber 1, group 0, port
// 0) are read after reset and written back unchanged. The write must be
// taken, and the queue must still send one 64 B packet per slot, which is
// 134 Gb/s with the overhead. The window starts after 240,000 cycles, when
// even a 1 MB burst at 100 Gb/s would have run out.
task automatic test_shape_open_writeback(tu_env env);
  localparam int QueueId = 9;
  localparam int Backlog = 2_000;
  localparam longint WindowStart = 120_000;
  localparam longint WindowEnd = 148_000;
  localparam longint Packets = 150_000;
  localparam int WritableBits = 76;
  int port = default_port(QueueId);
  int subscriber = QueueId / ClassSlots;
  int entries[3];
  bit [127:0] data;
  bit [127:0] again;
  int result;
  longint start_cycle = -1;
  longint end_cycle = -1;
  real rate;

  env.set_cycle_limit(600_000);
  env.set_pool(port, 1_000_000);
  env.set_drain(port, 128, 1);
  env.start();
  env.model.expect_drain = 1'b1;
  entries = '{env.model.shaper.subscriber_node(subscriber),
              env.model.shaper.group_node(subscriber / 8), env.model.shaper.port_node(port)};

  // READ AND WRITE BACK
  foreach (entries[i]) begin
    env.table_read(int'(TableShaper), entries[i], data, result);
    if (result != 0)
      env.error($sformatf("read of shaper entry %0d ended with %0d", entries[i], result));
    env.table_write(int'(TableShaper), entries[i], data, result);
    $display("RESULT shape_open_writeback_result entry %0d written back with result %0d (target 0)",
             entries[i], result);
    if (result != 0)
      env.error($sformatf("write-back of shaper entry %0d ended with %0d", entries[i], result));
    env.table_read(int'(TableShaper), entries[i], again, result);
    if (result != 0 || again[WritableBits-1:0] != data[WritableBits-1:0])
      env.error($sformatf("shaper entry %0d reads %h after its write-back of %h", entries[i],
                          again, data));
  end

  // BACKLOG WITH DEQUEUE OFF
  env.set_control(1'b1, 1'b0);
  for (int i = 0; i < Backlog; i++) void'(env.post(QueueId, MinPacketBytes));
  env.wait_posted();
  env.set_control(1'b1, 1'b1);

  // LINE RATE THROUGH THE WRITTEN ENTRIES
  env.traffic(1, 2, QueueId, QueueId, LenFixed);
  while (env.dequeued < Packets) begin
    @(env.sampled);
    if (start_cycle < 0 && env.dequeued >= WindowStart) start_cycle = env.cycle;
    if (end_cycle < 0 && env.dequeued >= WindowEnd) end_cycle = env.cycle;
  end
  env.traffic_stop();
  env.drain(50_000);

  rate = 2.0 * real'(WindowEnd - WindowStart) / real'(end_cycle - start_cycle);
  $display("RESULT shape_open_writeback dequeue %.3f per 2 cycles (target 1.000)", rate);
  if (rate < 0.999)
    env.error($sformatf("%.3f dequeues per 2 cycles after the write-back, below line rate", rate));
endtask

// A group whose backlogged subscribers all wait on the wheel has no list
// entry, so its map entry can be written although it holds descriptors. Four
// subscribers of group 20 send a burst of 64 B packets under a 50 Mb/s PIR
// with a 1,500 B burst and are left waiting with packets still queued. The group
// is then moved from port 4 to port 5 by a single write and back by a batch.
// The held packets must leave on the new port, and each must be released
// from the byte count of the port that admitted it. Both ports are limited to
// 20,000 B, and after each move and drain each port must admit exactly that
// much and drop one byte more with reason 6.
localparam int GroupMoveGroup = 20;
localparam int GroupMoveFirstSubscriber = 160;
localparam int GroupMoveSubscribers = 4;
localparam longint GroupMovePortLimit = 20_000;

task automatic test_group_move_waiting(tu_env env);
  localparam int HomePort = 4;
  localparam int OtherPort = 5;
  localparam real ShapedRate = 50.0e6;
  localparam int Burst = 1500;
  localparam int Packets = 24;  // 18 fit the burst
  localparam int MorePackets = 8;
  int result;
  int position;
  int code;
  bit slverr;

  env.set_cycle_limit(1_500_000);
  env.start();
  env.model.expect_drain = 1'b1;
  env.set_table(ThresholdTable, PortLimitIndex + HomePort, limit_entry(GroupMovePortLimit));
  env.set_table(ThresholdTable, PortLimitIndex + OtherPort, limit_entry(GroupMovePortLimit));
  for (int i = 0; i < GroupMoveSubscribers; i++)
    shape_set(env, env.model.shaper.subscriber_node(GroupMoveFirstSubscriber + i),
              tu_model_pkg::OpenRateBps, ShapedRate, tu_model_pkg::OpenBurstBytes, Burst);
  env.wait_cycles(10_000);

  // SINGLE WRITE TO THE OTHER PORT
  group_move_park(env, Packets);
  env.table_write(int'(TableGroupMap), GroupMoveGroup, 128'(OtherPort), result);
  $display("RESULT group_move_waiting_write result %0d (target 0)", result);
  if (result != 0)
    env.error($sformatf("group-map write ended with %0d while every backlogged subscriber waits",
                        result));
  group_move_drain(env, result == 0 ? OtherPort : HomePort);
  group_move_probe(env, HomePort);
  group_move_probe(env, OtherPort);

  // BATCH BACK TO THE FIRST PORT
  env.batch_stage(int'(TableGroupMap), GroupMoveGroup, 128'(HomePort), result);
  env.batch_stage(int'(TableClass), 8 * GroupMoveFirstSubscriber + 1, 128'd3000, result);
  group_move_park(env, MorePackets);
  env.batch_commit(result, position, code, slverr);
  $display("RESULT group_move_waiting_batch result %0d entry %0d code %0d (target 0, 0, 0)",
           result, position, code);
  if (slverr || result != 0)
    env.error($sformatf("batch move ended with result %0d entry %0d code %0d", result, position,
                        code));
  group_move_drain(env, result == 0 ? HomePort : OtherPort);
  group_move_probe(env, HomePort);
  group_move_probe(env, OtherPort);

  for (int i = 0; i < GroupMoveSubscribers; i++)
    shape_open(env, env.model.shaper.subscriber_node(GroupMoveFirstSubscriber + i));
  env.drain(100_000);
endtask

// Sends a burst to every subscriber of the group and waits until each has
// spent its bucket with packets left and cannot come back within the next
// 600 cycles, which cover the write or commit that follows.
task automatic group_move_park(tu_env env, int packets);
  bit parked;
  for (int i = 0; i < GroupMoveSubscribers; i++)
    for (int n = 0; n < packets; n++)
      void'(env.post(8 * (GroupMoveFirstSubscriber + i), MinPacketBytes));
  env.wait_posted();
  do begin
    env.wait_cycles(64);
    parked = 1'b1;
    for (int i = 0; i < GroupMoveSubscribers; i++) begin
      int subscriber = GroupMoveFirstSubscriber + i;
      if (env.model.queue_backlog(8 * subscriber) == 0 ||
          !env.model.shaper.surely_waiting(subscriber, env.cycle + 600))
        parked = 1'b0;
    end
  end while (!parked);
endtask

// Waits until the group has sent everything, and checks that what it held
// left on the given port.
task automatic group_move_drain(tu_env env, int port);
  longint sent_before = env.model.port_packets(port);
  longint held = 0;
  for (int i = 0; i < GroupMoveSubscribers; i++)
    held += env.model.queue_backlog(8 * (GroupMoveFirstSubscriber + i));
  env.drain(200_000);
  $display("RESULT group_move_waiting_port_%0d %0d of %0d held packets left on it", port,
           env.model.port_packets(port) - sent_before, held);
  if (env.model.port_packets(port) - sent_before != held)
    env.error($sformatf("%0d of %0d held packets left on port %0d",
                        env.model.port_packets(port) - sent_before, held, port));
endtask

// Fills the port to its limit with dequeue disabled. The last byte fits, one
// more is dropped for the port limit, and the port then drains.
task automatic group_move_probe(tu_env env, int port);
  int queue_id = 8 * (8 * port + 1);  // subscriber 8 x port + 1, group port, never shaped
  env.set_control(1'b1, 1'b0);
  void'(env.post_expect(queue_id, MaxPacketBytes, 0, 0));
  void'(env.post_expect(queue_id, MaxPacketBytes, 0, 0));
  void'(env.post_expect(queue_id, int'(GroupMovePortLimit) - 2 * MaxPacketBytes, 0, 0));
  void'(env.post_expect(queue_id, 1, 0, 6));
  env.wait_posted();
  env.wait_cycles(200);
  env.set_control(1'b1, 1'b1);
  env.drain(20_000);
  env.check_expected();
  env.expected_reason.delete();
endtask

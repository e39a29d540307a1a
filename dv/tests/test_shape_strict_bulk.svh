// Strict and bulk traffic on one shaped subscriber. Subscriber 24 on port 3
// sends 1,500 B bulk packets under a 1 Gb/s PIR with a 1,500 B burst, so
// every bulk packet spends its bucket for about 4,900 cycles. A 64 B strict
// packet is posted at offsets around the time its bucket turns positive
// again, and some of them arrive while the bulk packet that spends the
// bucket again is in flight. Subscribers 25 and 26 of the same group keep the
// port busy. No other group is loaded, so the subscriber resumes its turn at
// the head of its group as soon as it returns.
task automatic test_shape_strict_bulk(tu_env env);
  localparam int Port = 3;
  localparam int Subscriber = 24;
  localparam int BulkQueue = 8 * Subscriber;
  localparam int StrictQueue = 8 * Subscriber + 7;
  localparam int StrictLength = 64;
  localparam int DrainBytes = 32;  // per cycle, about 100 Gb/s
  localparam int MaxPacketCycles = (MaxPacketBytes + DrainBytes - 1) / DrainBytes;
  localparam real ShapedRate = 1.0e9;
  localparam int Burst = 1500;
  localparam int FirstOffset = -48;
  localparam int LastOffset = 144;
  localparam int OffsetStep = 2;
  localparam int Rounds = 2;
  localparam int MinHits = 4;
  localparam longint GapLimit = 2 * MaxPacketCycles + 48;  // port quiet while strict waits
  int others[2] = '{8 * 25, 8 * 26};
  int other_lengths[2] = '{MaxPacketBytes, 1500};
  int node;
  int result;
  int hits = 0;
  int strict_sent = 0;
  longint worst_wait = 0;
  longint worst_excess = -1_000_000;
  longint longest_gap = 0;
  longint window_start_cycle;
  real port_rate;

  env.set_cycle_limit(2_000_000);
  env.set_pool(Port, 32768);
  env.set_drain(Port, DrainBytes, 1);
  env.start();
  env.model.expect_drain = 1'b1;
  node = env.model.shaper.subscriber_node(Subscriber);

  // SHAPED SUBSCRIBER WITH A STRICT CLASS
  env.table_write(int'(TableClass), StrictQueue, 128'(1536) | (128'(1) << 17), result);
  if (result != 0) env.error($sformatf("class write ended with %0d", result));
  shape_set(env, node, ShapedRate, ShapedRate, Burst, Burst);

  // BACKLOG ON EVERY SUBSCRIBER
  strict_bulk_top_up(env, BulkQueue, 1500, others, other_lengths);
  env.wait_cycles(20_000);
  env.model.window_start();
  window_start_cycle = env.cycle;

  for (int round = 0; round < Rounds; round++) begin
    for (int offset = FirstOffset; offset <= LastOffset; offset += OffsetStep) begin
      longint bulk_before;
      longint target;
      longint post_cycle;
      longint positive;
      longint bound;
      longint wait_cycles;
      longint last_out;
      longint port_packets;
      bit [31:0] handle;

      // Wait for a bulk packet that spends the bucket, then aim at its refill.
      bulk_before = env.model.packets_out(BulkQueue);
      while (env.model.packets_out(BulkQueue) == bulk_before ||
             env.model.shaper.pir_now(node, env.cycle) > 0.0) begin
        strict_bulk_top_up(env, BulkQueue, 1500, others, other_lengths);
        env.wait_cycles(8);
      end
      target = env.model.shaper.pir_positive[node] + longint'(offset);
      while (env.cycle < target) begin
        if (env.cycle % 64 == 0) strict_bulk_top_up(env, BulkQueue, 1500, others, other_lengths);
        @(env.sampled);
      end

      // STRICT PACKET
      bulk_before = env.model.packets_out(BulkQueue);
      handle = env.post(StrictQueue, StrictLength);
      env.wait_posted();
      post_cycle = env.outstanding.exists(handle) ? env.outstanding[handle].cycle : env.cycle;
      positive = env.model.shaper.pir_positive[node];
      last_out = env.cycle;
      port_packets = env.model.port_packets(Port);
      while (!env.outcomes.exists(handle)) begin
        if (env.model.port_packets(Port) != port_packets) begin
          if (env.cycle - last_out > longest_gap) longest_gap = env.cycle - last_out;
          last_out = env.cycle;
          port_packets = env.model.port_packets(Port);
        end
        if (env.cycle - post_cycle > 200_000) begin
          env.error($sformatf("strict packet at offset %0d never left", offset));
          break;
        end
        if (env.cycle % 64 == 0) strict_bulk_top_up(env, BulkQueue, 1500, others, other_lengths);
        @(env.sampled);
        if (!env.outcomes.exists(handle)) positive = env.model.shaper.pir_positive[node];
      end
      if (!env.outcomes.exists(handle)) continue;
      strict_sent++;
      if (env.model.packets_out(BulkQueue) > bulk_before) hits++;

      // BOUND FROM THE BUCKET
      wait_cycles = env.outcomes[handle].cycle - post_cycle;
      bound = (positive > post_cycle ? positive - post_cycle + shape_return_lateness(2) : 0) +
          longint'(MaxPacketCycles) + 48;
      if (wait_cycles > worst_wait) worst_wait = wait_cycles;
      if (wait_cycles - bound > worst_excess) worst_excess = wait_cycles - bound;
      if (wait_cycles > bound)
        env.error($sformatf("strict packet at offset %0d waited %0d cycles, bound %0d", offset,
                            wait_cycles, bound));
    end
  end
  port_rate = real'(env.model.port_bytes(Port)) / real'(env.cycle - window_start_cycle);

  $display("RESULT shape_strict_bulk_hits %0d of %0d strict packets ", hits, strict_sent,
           "met a spending bulk packet in flight (target %0d or more)", MinHits);
  $display("RESULT shape_strict_bulk_wait_max %0d cycles", worst_wait);
  $display("RESULT shape_strict_bulk_margin %0d cycles (target 0 or less)", worst_excess);
  $display("RESULT shape_strict_bulk_port_rate %.3f B per cycle of %0d", port_rate, DrainBytes);
  $display("RESULT shape_strict_bulk_longest_gap %0d cycles between dequeues of the port ",
           longest_gap, "while a strict packet waited (target %0d or less)", GapLimit);
  if (hits < MinHits)
    env.error($sformatf("only %0d strict packets met a spending bulk packet", hits));
  if (longest_gap > GapLimit)
    env.error($sformatf("port sent nothing for %0d cycles while a strict packet waited",
                        longest_gap));

  shape_open(env, node);
  env.set_drain(Port, 2048, 1);
  env.drain(200_000);
endtask

task automatic strict_bulk_top_up(tu_env env, int bulk_queue, int bulk_length, int others[2],
                                  int other_lengths[2]);
  if (env.directed.size() != 0) return;
  if (env.model.queue_backlog(bulk_queue) < 4) void'(env.post(bulk_queue, bulk_length));
  foreach (others[i])
    if (env.model.queue_backlog(others[i]) < 8) void'(env.post(others[i], other_lengths[i]));
endtask

task automatic test_one_queue_line_rate(tu_env env);
  localparam int QueueId = 9;
  localparam int Backlog = 2_000;
  localparam longint WindowStart = 500;
  localparam longint WindowEnd = 18_000;
  localparam longint Packets = 20_000;
  int port = default_port(QueueId);
  longint start_cycle = -1;
  longint end_cycle = -1;
  real rate;

  env.set_cycle_limit(200_000);
  env.set_pool(port, 1_000_000);
  env.set_drain(port, 128, 1);
  env.start();

  // BACKLOG WITH DEQUEUE OFF
  env.set_control(1'b1, 1'b0);
  for (int i = 0; i < Backlog; i++) void'(env.post(QueueId, MinPacketBytes));
  env.wait_posted();
  env.set_control(1'b1, 1'b1);

  // KEEP IT BACKLOGGED
  env.traffic(1, 2, QueueId, QueueId, LenFixed);
  while (env.dequeued < Packets) begin
    @(env.sampled);
    if (start_cycle < 0 && env.dequeued >= WindowStart) start_cycle = env.cycle;
    if (end_cycle < 0 && env.dequeued >= WindowEnd) end_cycle = env.cycle;
  end
  env.traffic_stop();
  env.drain(50_000);

  rate = 2.0 * real'(WindowEnd - WindowStart) / real'(end_cycle - start_cycle);
  $display("RESULT one_queue_line_rate dequeue %.3f per 2 cycles", rate);
endtask

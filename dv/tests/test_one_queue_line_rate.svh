task automatic test_one_queue_line_rate(tu_env env);
  localparam int QueueId = 9;
  localparam int Backlog = 2_000;
  localparam longint WindowStart = 500;
  localparam longint WindowEnd = 18_000;
  localparam longint Packets = 20_000;
  localparam real MinRate = 0.9995;
  int port = default_port(QueueId);
  longint start_cycle = -1;
  longint end_cycle = -1;
  longint start_accepted = 0;
  longint end_accepted = 0;
  real enqueue_rate;
  real dequeue_rate;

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
  // Beats keep arriving at the same queue through the window, so every slot
  // has an enqueue and a dequeue of one queue.
  env.traffic(1, 2, QueueId, QueueId, LenFixed);
  while (env.dequeued < Packets) begin
    @(env.sampled);
    if (start_cycle < 0 && env.dequeued >= WindowStart) begin
      start_cycle = env.cycle;
      start_accepted = env.accepted;
    end
    if (end_cycle < 0 && env.dequeued >= WindowEnd) begin
      end_cycle = env.cycle;
      end_accepted = env.accepted;
    end
  end
  env.traffic_stop();
  env.drain(50_000);
  if (env.discarded != 0) env.error($sformatf("%0d descriptors discarded", env.discarded));

  // STEADY WINDOW RATES
  if (start_cycle < 0 || end_cycle <= start_cycle) begin
    env.error("rate window never opened or closed");
    return;
  end
  enqueue_rate = 2.0 * real'(end_accepted - start_accepted) / real'(end_cycle - start_cycle);
  dequeue_rate = 2.0 * real'(WindowEnd - WindowStart) / real'(end_cycle - start_cycle);
  $display("RESULT one_queue_line_rate enqueue %.4f per 2 cycles", enqueue_rate);
  $display("RESULT one_queue_line_rate dequeue %.4f per 2 cycles", dequeue_rate);
  if (enqueue_rate < MinRate || dequeue_rate < MinRate)
    env.error("below one enqueue and one dequeue every 2 cycles");
endtask

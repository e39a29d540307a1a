task automatic test_first_cycle(tu_env env);
  localparam int QueueId = 70;
  localparam int TablePortIndex = 5;
  localparam bit [127:0] PortEntry = 128'h1ff;  // port enabled, every class pause-enabled
  bit [31:0] data;
  bit [31:0] handle;
  bit [127:0] entry;
  bit slverr;
  longint last_zero_cycle = -1;
  longint first_one_cycle = -1;
  int result;

  env.set_cycle_limit(150_000);
  env.reset_begin();
  env.wait_cycles(8);

  // BEAT WAITING THROUGH RESET
  handle = env.post(QueueId, MinPacketBytes);

  // ACCESS IN THE FIRST CYCLE AFTER RESET
  // The setup phase starts on the edge that releases rst_ni, so pready_o must
  // wait for the synchronizer and then complete at once.
  fork
    env.reset_end();
    env.reg_read(env.reg_id, data, slverr);
  join
  if (slverr || data != env.id_value)
    env.error($sformatf("ID read %h (pslverr %0d) across the reset release", data, slverr));
  if (env.apb_done_cycle != env.release_cycle + longint'(ResetSyncCycles) + 1)
    env.error($sformatf("ID read completed %0d cycles after the release",
                        env.apb_done_cycle - env.release_cycle));

  // TABLE COMMAND DURING INITIALIZATION
  env.reg_write(env.reg_table_data[0], PortEntry[31:0], slverr);
  env.reg_write(env.reg_table_index, TablePortIndex, slverr);
  env.reg_write(env.reg_table_cmd, 32'(TablePort) | env.table_cmd_write, slverr);
  if (slverr) env.error("table command refused during initialization");
  env.reg_read(env.reg_table_status, data, slverr);
  if ((data & env.table_status_busy) == 0)
    env.error($sformatf("TABLE_STATUS %h during initialization, expected busy", data));

  // POLL STATUS BACK TO BACK
  while (first_one_cycle < 0 && env.cycle < 120_000) begin
    env.reg_read(env.reg_status, data, slverr);
    if (env.apb_wait_states != 0)
      env.error($sformatf("STATUS read took %0d wait states", env.apb_wait_states));
    if ((data & env.status_init_done) != 0) first_one_cycle = env.apb_done_cycle;
    else last_zero_cycle = env.apb_done_cycle;
  end
  if (first_one_cycle < 0) env.error("initialization never ended");

  // BEAT TAKEN IN THE FIRST CYCLE AFTER INITIALIZATION
  // STATUS and s_axis_tready may sit up to two registers apart.
  env.wait_posted();
  env.drain(5_000);
  if (!env.outcomes.exists(handle)) begin
    env.error("beat held through the reset never came out");
  end else if (env.outcomes[handle].accept_cycle <= last_zero_cycle - 2 ||
               env.outcomes[handle].accept_cycle > first_one_cycle + 2) begin
    env.error($sformatf("beat taken in cycle %0d, STATUS read 0 in %0d and 1 in %0d",
                        env.outcomes[handle].accept_cycle, last_zero_cycle, first_one_cycle));
  end

  // COMMAND RAN WHEN INITIALIZATION ENDED
  env.reg_read(env.reg_table_status, data, slverr);
  if ((data & env.table_status_busy) != 0 || (data & env.table_status_done) == 0 ||
      (data & env.table_status_result_mask) != 0)
    env.error($sformatf("TABLE_STATUS %h after initialization", data));
  env.table_read(int'(TablePort), TablePortIndex, entry, result);
  if (result != 0 || entry[8:0] != PortEntry[8:0])
    env.error($sformatf("port entry reads %h with result %0d", entry, result));

  // CREDIT IN THE FIRST READY CYCLE
  if (env.first_return_cycle != env.first_ready_cycle)
    env.error($sformatf("first credit return taken in cycle %0d, credit_ready_o first high in %0d",
                        env.first_return_cycle, env.first_ready_cycle));
endtask

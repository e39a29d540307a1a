// Port dequeue unit with byte credits, credit holds, pause and the output bus.
module tu_port
  import tu_pkg::*;
#(
    parameter tu_cfg_t Cfg = TuProductCfg,
    parameter type credit_check_t = tu_pkg::credit_check_t,
    parameter type credit_hold_t = tu_pkg::credit_hold_t,
    parameter type dequeue_t = tu_pkg::dequeue_t,
    parameter type discard_t = tu_pkg::discard_t,
    parameter type out_desc_t = tu_pkg::out_desc_t,
    parameter type table_req_t = tu_pkg::table_req_t,
    parameter type table_rsp_t = tu_pkg::table_rsp_t
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic phase_i,
    output logic init_done_o,

    // TABLE ACCESS
    input  logic       table_req_valid_i,
    input  table_req_t table_req_i,
    output logic       table_rsp_valid_o,
    output table_rsp_t table_rsp_o,

    // CREDIT RETURN
    input  logic                         credit_valid_i,
    input  logic [        PortWidth-1:0] credit_port_i,
    input  logic [CreditReturnWidth-1:0] credit_bytes_i,
    output logic                         credit_ready_o,
    output logic [         MaxPorts-1:0] credit_overflow_o,

    // PAUSE
    input  logic [MaxPorts-1:0][ClassSlots-1:0] pause_i,
    output logic [MaxPorts-1:0][ClassSlots-1:0] pause_o,

    // CREDIT CHECK AND HOLD
    input  credit_check_t                credit_check_i,
    output logic                         credit_ok_o,
    input  logic                         credit_charge_valid_i,
    input  logic                         credit_hold_valid_i,
    input  credit_hold_t                 credit_hold_i,
    input  logic          [MaxPorts-1:0] strict_arrival_i,
    output logic          [MaxPorts-1:0] port_ready_o,

    // OUTPUT BUS
    input  logic      dequeue_valid_i,
    input  dequeue_t  dequeue_i,
    input  logic      discard_valid_i,
    input  discard_t  discard_i,
    output logic      out_valid_o,
    output out_desc_t out_o
);

  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned EntryWidth = $bits(port_entry_t);

  typedef logic [CreditWidth-1:0] credit_t;

  localparam credit_t CreditMax = '1;

  // RUN STATE
  // Credit returns are taken from the first cycle the synchronized reset is high.
  // The reset comes from the synchronizer flop, so it is a clean level here.
  // verilator lint_off SYNCASYNCNET // the synchronized reset is a flop output and safe as data
  assign init_done_o = rst_ni;
  assign credit_ready_o = rst_ni;
  // verilator lint_on SYNCASYNCNET

  // PORT TABLE
  // A command waits for the end of a slot so that every stage of a slot sees one entry.
  logic [MaxPorts-1:0] enable_q;
  class_mask_t [MaxPorts-1:0] pause_enable_q;
  logic command_q;
  logic command_write_q;
  logic command_check_q;  // answered as a write, nothing written
  logic command_bad_q;
  port_t command_port_q;
  port_entry_t command_entry_q;
  logic command_apply;
  logic rsp_valid_q;
  table_status_e rsp_status_q;
  port_entry_t rsp_entry_q;
  port_entry_t current_entry;

  assign command_apply = command_q && phase_i;
  assign current_entry = '{
          enable: enable_q[command_port_q],
          pause_enable: pause_enable_q[command_port_q]
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_q <= 1'b0;
      command_write_q <= 1'b0;
      command_check_q <= 1'b0;
      command_bad_q <= 1'b0;
      command_port_q <= '0;
      command_entry_q <= '0;
    end else if (table_req_valid_i && table_req_i.table_id == TablePort) begin
      command_q <= 1'b1;
      command_write_q <= table_req_i.write;
      command_check_q <= table_req_i.check;
      command_bad_q <= 32'(table_req_i.index) >= NumPorts;
      command_port_q <= port_t'(table_req_i.index);
      command_entry_q <= table_req_i.data[EntryWidth-1:0];
    end else if (command_apply) begin
      command_q <= 1'b0;
    end
  end

  for (genvar p = 0; p < MaxPorts; p++) begin : gen_entry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        enable_q[p] <= p < NumPorts;
        pause_enable_q[p] <= '1;
      end else if (command_apply && command_write_q && !command_check_q && !command_bad_q
                   && command_port_q == port_t'(p)) begin
        enable_q[p] <= command_entry_q.enable;
        pause_enable_q[p] <= command_entry_q.pause_enable;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q  <= 1'b0;
      rsp_status_q <= TableOk;
      rsp_entry_q  <= '0;
    end else begin
      rsp_valid_q <= command_apply;
      if (command_apply) begin
        rsp_status_q <= command_bad_q ? TableBadIndex : TableOk;
        if (command_bad_q) begin
          rsp_entry_q <= '0;
        end else if (command_write_q) begin
          rsp_entry_q <= command_entry_q;
        end else begin
          rsp_entry_q <= current_entry;
        end
      end
    end
  end

  always_comb begin
    table_rsp_o = '0;
    table_rsp_o.status = rsp_status_q;
    table_rsp_o.data[EntryWidth-1:0] = rsp_entry_q;
  end

  assign table_rsp_valid_o = rsp_valid_q;

  // PAUSE
  // Sampled at the slot boundary so that both phases of a slot see the same pause.
  logic [MaxPorts-1:0][ClassSlots-1:0] pause_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pause_q <= '0;
    end else if (phase_i) begin
      pause_q <= pause_i;
    end
  end

  for (genvar p = 0; p < MaxPorts; p++) begin : gen_pause
    assign pause_o[p] = pause_q[p] & pause_enable_q[p];
  end

  // CREDIT COUNTERS
  credit_t [MaxPorts-1:0] credit_q;
  logic [MaxPorts-1:0] overflow_q;
  logic credit_take;

  assign credit_take = credit_valid_i;

  // The settled sum and the saturated value are formed side by side so that the
  // return and the charge share one adder stage.
  for (genvar p = 0; p < MaxPorts; p++) begin : gen_credit
    credit_t returned;
    credit_t charged;
    logic [CreditWidth:0] raised;
    credit_t settled;

    assign returned = (credit_take && credit_port_i == port_t'(p))
        ? CreditWidth'(credit_bytes_i) : '0;
    assign charged = (credit_charge_valid_i && credit_check_i.port == port_t'(p))
        ? CreditWidth'(credit_check_i.length) : '0;
    assign raised = {1'b0, credit_q[p]} + {1'b0, returned};
    assign settled = credit_q[p] + returned - charged;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[p]   <= '0;
        overflow_q[p] <= 1'b0;
      end else begin
        credit_q[p]   <= raised[CreditWidth] ? CreditMax - charged : settled;
        overflow_q[p] <= raised[CreditWidth];
      end
    end
  end

  assign credit_overflow_o = overflow_q;

  // CREDIT CHECK
  // The result is registered at the end of phase 0, and the node scheduler commits
  // or squashes with it in phase 1.
  logic credit_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_ok_q <= 1'b0;
    end else if (!phase_i) begin
      credit_ok_q <= credit_q[credit_check_i.port] >= CreditWidth'(credit_check_i.length);
    end
  end

  assign credit_ok_o = credit_ok_q;

  // CREDIT HOLD
  logic [MaxPorts-1:0] hold_q;
  length_t [MaxPorts-1:0] hold_length_q;
  class_t [MaxPorts-1:0] hold_class_q;

  for (genvar p = 0; p < MaxPorts; p++) begin : gen_hold
    logic hold_set;
    logic hold_release;

    // A strict arrival in the cycle of the hold cancels it, or the strict packet
    // would wait behind the bulk packet that failed.
    assign hold_set = credit_hold_valid_i && credit_hold_i.port == port_t'(p)
        && !strict_arrival_i[p];
    assign hold_release = credit_q[p] >= CreditWidth'(hold_length_q[p])
        || pause_o[p][hold_class_q[p]] || strict_arrival_i[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_q[p] <= 1'b0;
        hold_length_q[p] <= '0;
        hold_class_q[p] <= '0;
      end else if (hold_set) begin
        hold_q[p] <= 1'b1;
        hold_length_q[p] <= credit_hold_i.length;
        hold_class_q[p] <= credit_hold_i.class_id;
      end else if (hold_release) begin
        hold_q[p] <= 1'b0;
      end
    end

    assign port_ready_o[p] = enable_q[p] && credit_q[p] != '0 && !hold_q[p];
  end

  // OUTPUT BUS
  // Each source may deliver once per slot, so one holding register per source and
  // one output register carry every descriptor, oldest first.
  out_desc_t dequeue_desc;
  out_desc_t discard_desc;
  out_desc_t dequeue_held_desc_q;
  out_desc_t discard_held_desc_q;
  out_desc_t dequeue_next;
  out_desc_t discard_next;
  logic dequeue_held_q;
  logic discard_held_q;
  logic dequeue_pending;
  logic discard_pending;
  logic pick_dequeue;
  logic pick_discard;
  logic dequeue_park;
  logic discard_park;
  logic out_valid_q;
  out_desc_t out_q;

  always_comb begin
    dequeue_desc = '0;
    dequeue_desc.port = dequeue_i.port;
    dequeue_desc.handle = dequeue_i.handle;
    dequeue_desc.length = WireLengthWidth'(dequeue_i.length);
    dequeue_desc.queue = WireQueueWidth'(dequeue_i.queue);
    dequeue_desc.color = dequeue_i.color;
    dequeue_desc.discard = 1'b0;
    dequeue_desc.reason = DropNone;

    discard_desc = '0;
    discard_desc.port = discard_i.port;
    discard_desc.handle = discard_i.handle;
    discard_desc.length = discard_i.length;
    discard_desc.queue = discard_i.queue;
    discard_desc.color = discard_i.color;
    discard_desc.discard = 1'b1;
    discard_desc.reason = discard_i.reason;
  end

  assign dequeue_pending = dequeue_held_q || dequeue_valid_i;
  assign discard_pending = discard_held_q || discard_valid_i;
  assign dequeue_next = dequeue_held_q ? dequeue_held_desc_q : dequeue_desc;
  assign discard_next = discard_held_q ? discard_held_desc_q : discard_desc;

  // Held entries are older, so a held discard goes ahead of a new dequeue.
  assign pick_discard = discard_pending && (!dequeue_pending || (discard_held_q && !dequeue_held_q));
  assign pick_dequeue = dequeue_pending && !pick_discard;

  // A new descriptor that does not go straight out waits in its holding register.
  assign dequeue_park = dequeue_valid_i && (dequeue_held_q || !pick_dequeue);
  assign discard_park = discard_valid_i && (discard_held_q || !pick_discard);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dequeue_held_q <= 1'b0;
      discard_held_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      dequeue_held_q <= (dequeue_held_q && !pick_dequeue) || dequeue_park;
      discard_held_q <= (discard_held_q && !pick_discard) || discard_park;
      out_valid_q <= pick_dequeue || pick_discard;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dequeue_park) begin
      dequeue_held_desc_q <= dequeue_desc;
    end
    if (discard_park) begin
      discard_held_desc_q <= discard_desc;
    end
    if (pick_dequeue || pick_discard) begin
      out_q <= pick_discard ? discard_next : dequeue_next;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;

  // Only the port entry bits of the table data are read.
  logic unused;
  assign unused = ^{table_req_i.data[TableDataWidth-1:EntryWidth], table_req_i.clear};

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  one_table_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_req_valid_i && table_req_i.table_id == TablePort |-> !command_q && !rsp_valid_q);

  table_response_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      command_apply |=> table_rsp_valid_o ##1 !table_rsp_valid_o);

  table_response_follows_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_rsp_valid_o |-> $past(
      command_apply
  ));

  charge_within_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_charge_valid_i |-> credit_q[credit_check_i.port] >= CreditWidth'(credit_check_i.length));

  overflow_from_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_overflow_o != '0 |-> $past(
      credit_take
  ) && credit_overflow_o == MaxPorts'(1) << $past(
      credit_port_i
  ));

  dequeue_never_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dequeue_valid_i && dequeue_held_q |-> pick_dequeue);

  discard_never_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      discard_valid_i && discard_held_q |-> pick_discard);

  one_beat_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pick_dequeue && pick_discard));

  // Every descriptor taken is either held or on the bus until it leaves.
  int unsigned taken_q;
  int unsigned sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= 0;
      sent_q  <= 0;
    end else begin
      taken_q <= taken_q + 32'(dequeue_valid_i) + 32'(discard_valid_i);
      sent_q  <= sent_q + 32'(out_valid_o);
    end
  end

  output_conserves :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      taken_q - sent_q == 32'(dequeue_held_q) + 32'(discard_held_q) + 32'(out_valid_q));

  // COVER POINTS
  logic [MaxPorts-1:0] hold_paused;

  for (genvar p = 0; p < MaxPorts; p++) begin : gen_hold_paused
    assign hold_paused[p] = hold_q[p] && pause_o[p][hold_class_q[p]];
  end

  c_credit_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) credit_overflow_o != '0);

  c_hold_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) credit_hold_valid_i);

  c_hold_ended_by_pause :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hold_paused != '0);
`endif

endmodule

// Class scheduler, with strict priority above deficit round robin over the classes of a subscriber.
module tu_class_sched
  import tu_pkg::*;
#(
    parameter tu_cfg_t Cfg = TuProductCfg,
    parameter type class_req_t = tu_pkg::class_req_t,
    parameter type class_rsp_t = tu_pkg::class_rsp_t,
    parameter type queue_row_t = tu_pkg::queue_row_t,
    parameter type link_t = tu_pkg::link_t,
    parameter type commit_t = tu_pkg::commit_t,
    parameter type table_req_t = tu_pkg::table_req_t,
    parameter type table_rsp_t = tu_pkg::table_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic phase_i,

    output logic init_done_o,

    // TABLE ACCESS
    input  logic       table_req_valid_i,
    input  table_req_t table_req_i,
    output logic       table_rsp_valid_o,
    output table_rsp_t table_rsp_o,
    input  logic       node_taken_i,  // the node scheduler has taken a class write
    output logic       write_done_o,  // a class write is written or refused

    input logic [MaxPorts-1:0][ClassSlots-1:0] pause_i,

    // DECISION PIPELINE
    input  logic       s3_valid_i,
    input  class_req_t s3_req_i,
    input  queue_row_t row_i,
    output logic       link_req_valid_o,
    output pointer_t   link_req_o,
    input  link_t      link_i,
    output logic       s4_valid_o,
    output class_rsp_t s4_rsp_o,
    input  logic       s4_kill_i,
    input  logic       s5_squash_i,
    input  logic       commit_valid_i,
    input  commit_t    commit_i
);

  // SIZES
  localparam int unsigned AddrWidth = width_of(Cfg.NumSubscribers);
  localparam int unsigned MinQuantum = 64;
  localparam int unsigned MaxQuantum = 65536;
  localparam int unsigned DeficitWidth = ClassQuantumWidth;
  localparam int unsigned RoundsWidth = $clog2(Cfg.MaxPacketBytes / MinQuantum + 2);
  localparam int unsigned SumWidth = DeficitWidth + 1;
  localparam logic [ClassQuantumWidth-1:0] ResetQuantum = ClassQuantumWidth'(1536);
  localparam logic [ClassRecipWidth-1:0] ResetRecip = ClassRecipWidth'(1398102);
  localparam logic [SumWidth-1:0] DeficitLimit = SumWidth'({DeficitWidth{1'b1}});

  typedef logic [AddrWidth-1:0] address_t;
  typedef logic [DeficitWidth-1:0] deficit_t;
  typedef logic [ClassQuantumWidth-1:0] quantum_t;
  typedef logic [ClassRecipWidth-1:0] recip_t;
  typedef logic [RoundsWidth-1:0] rounds_t;

  typedef struct packed {
    quantum_t quantum;
    recip_t   recip;
    logic     strict;
  } class_setting_t;

  typedef struct packed {
    class_t                          visit;
    deficit_t [ClassSlots-1:0]       deficit;
    class_setting_t [ClassSlots-1:0] setting;
  } state_entry_t;

  localparam int unsigned EntryWidth = $bits(state_entry_t);

  // A decision between S4 and apply. A skip is stored with its deficits before the
  // rounds are added, and the rounds are added in the first cycle of S5.
  typedef struct packed {
    logic                      valid;
    subscriber_t               subscriber;
    decision_e                 kind;
    class_t                    class_id;
    link_t                     link;
    logic                      link_valid;
    class_t                    visit;
    deficit_t [ClassSlots-1:0] deficit;
    logic                      pending;
    class_t                    visit_before;
    class_mask_t               contender;
    class_mask_t               winner;
    rounds_t [ClassSlots-1:0]  rounds;
    quantum_t [ClassSlots-1:0] quantum;
  } record_t;

  typedef struct packed {
    logic                      valid;
    subscriber_t               subscriber;
    decision_e                 kind;
    class_t                    class_id;
    link_t                     link;
    logic                      link_valid;
    class_t                    visit;
    deficit_t [ClassSlots-1:0] deficit;
  } settled_t;

  // STATE RAM
  logic         ram_re;
  address_t     ram_raddr;
  state_entry_t ram_rdata;
  logic         ram_we;
  address_t     ram_waddr;
  state_entry_t ram_wdata;
  state_entry_t ram_wmask;

  tu_ram_1r1w #(
      .Depth(Cfg.NumSubscribers),
      .Width(EntryWidth)
  ) u_state_ram (
      .clk_i  (clk_i),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .wmask_i(ram_wmask)
  );

  // INITIALIZATION SWEEP
  logic         init_valid;
  address_t     init_address;
  logic         init_done;
  state_entry_t init_entry;

  always_comb begin
    init_entry = '0;
    for (int c = 0; c < ClassSlots; c++) begin
      init_entry.setting[c].quantum = ResetQuantum;
      init_entry.setting[c].recip   = ResetRecip;
    end
  end

  tu_init_sweep #(
      .Entries(Cfg.NumSubscribers)
  ) u_init (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_o(init_valid),
      .addr_o (init_address),
      .done_o (init_done)
  );

  assign init_done_o = init_done;

  // TABLE REQUESTS
  logic           table_busy_q;
  table_req_t     table_q;
  logic           table_read_q;
  logic           table_rsp_valid_q;
  table_rsp_t     table_rsp_q;
  logic           node_wait_q;  // a class write not yet taken by the node scheduler
  subscriber_t    table_subscriber;
  class_t         table_class;
  logic           table_bad;
  logic           table_read;
  logic           table_write;
  logic           table_check;
  logic           table_quantum_ok;
  logic           table_hold;
  class_entry_t   table_entry;
  class_entry_t   read_entry;
  class_setting_t write_setting;
  class_setting_t read_setting;

  // Bypass of a table write that meets the S3 read of its subscriber
  logic           bypass_valid_q;
  class_t         bypass_class_q;
  class_setting_t bypass_setting_q;

  assign table_subscriber = subscriber_of(queue_t'(table_q.index));
  assign table_class = class_of(queue_t'(table_q.index));
  assign table_bad = 32'(table_q.index) >= ClassSlots * Cfg.NumSubscribers
      || 32'(table_class) >= Cfg.NumClasses;
  assign table_entry = class_entry_t'(table_q.data[$bits(class_entry_t)-1:0]);
  assign table_quantum_ok = 32'(table_entry.quantum) >= MinQuantum
      && 32'(table_entry.quantum) <= MaxQuantum;
  assign write_setting = '{
          quantum: table_entry.quantum,
          recip: table_entry.recip,
          strict: table_entry.strict
      };

  // DECISION STAGE S4
  logic       s4_valid_q;
  class_req_t s4_req_q;
  logic       forward1_q;  // state from the decision now in S5
  logic       forward2_q;  // state from the decision now in S6
  logic       pop1_q;
  logic       pop2_q;
  decision_e  s4_kind_q;
  record_t    record1_q;  // S5
  settled_t   record2_q;  // S6

  // A table write waits while a skip of its subscriber is in S4, because the next
  // decision takes that skip's rounds as known and must see the same quanta.
  assign table_hold = s4_valid_q && s4_kind_q == DecSkip && s4_req_q.subscriber == table_subscriber;
  // A check is answered at once and touches no state.
  assign table_check = table_busy_q && init_done && !table_bad && table_q.check;
  assign table_read = table_busy_q && init_done && !table_bad && !table_q.write
      && !table_q.check && !phase_i && !s3_valid_i;
  assign table_write = table_busy_q && init_done && !table_bad && table_q.write
      && !table_q.check && phase_i && !table_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_busy_q      <= 1'b0;
      table_q           <= '0;
      table_read_q      <= 1'b0;
      table_rsp_valid_q <= 1'b0;
      table_rsp_q       <= '0;
      bypass_valid_q    <= 1'b0;
      bypass_class_q    <= '0;
      bypass_setting_q  <= '0;
      node_wait_q       <= 1'b0;
    end else begin
      if (table_req_valid_i && table_req_i.table_id == TableClass) begin
        node_wait_q <= table_req_i.write && !table_req_i.check;
      end else if (node_taken_i) begin
        node_wait_q <= 1'b0;
      end

      table_read_q <= table_read;
      if (table_rsp_valid_o) begin
        table_rsp_valid_q <= 1'b0;
      end

      if (table_req_valid_i && table_req_i.table_id == TableClass) begin
        table_busy_q <= 1'b1;
        table_q      <= table_req_i;
      end

      if (table_busy_q && init_done && table_bad) begin
        table_busy_q      <= 1'b0;
        table_rsp_valid_q <= 1'b1;
        table_rsp_q       <= '{status: TableBadIndex, data: '0};
      end else if (table_check) begin
        table_busy_q      <= 1'b0;
        table_rsp_valid_q <= 1'b1;
        table_rsp_q       <= '{status: table_quantum_ok ? TableOk : TableBadValue, data: '0};
      end else if (table_write) begin
        table_busy_q      <= 1'b0;
        table_rsp_valid_q <= 1'b1;
        table_rsp_q       <= '{status: TableOk, data: '0};
      end else if (table_read) begin
        table_busy_q <= 1'b0;
      end

      if (table_read_q) begin
        table_rsp_valid_q <= 1'b1;
        table_rsp_q       <= '{status: TableOk, data: TableDataWidth'(read_entry)};
      end

      if (s3_valid_i) begin
        bypass_valid_q   <= table_write && s3_req_i.subscriber == table_subscriber;
        bypass_class_q   <= table_class;
        bypass_setting_q <= write_setting;
      end
    end
  end

  // Class of a table read, held until its response goes out
  class_t table_read_class_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_read_class_q <= '0;
    end else if (table_read) begin
      table_read_class_q <= table_class;
    end
  end

  assign read_setting = ram_rdata.setting[table_read_class_q];
  assign read_entry = '{
          recip: read_setting.recip,
          reserved: '0,
          strict: read_setting.strict,
          quantum: read_setting.quantum
      };

  // The answer of a class write waits until the node scheduler has taken the write, so the
  // next table request cannot overwrite its op there.
  assign table_rsp_valid_o = table_rsp_valid_q && !node_wait_q;
  assign write_done_o = table_write || (table_busy_q && init_done && table_bad && table_q.write
      && !table_q.check);
  assign table_rsp_o = table_rsp_q;

  // S3 REQUEST
  logic match1;
  logic match2;

  assign match1 = s4_valid_q && !s4_kill_i && s4_req_q.subscriber == s3_req_i.subscriber;
  assign match2 = record1_q.valid && !s5_squash_i && record1_q.subscriber == s3_req_i.subscriber;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_req_q   <= '0;
      forward1_q <= 1'b0;
      forward2_q <= 1'b0;
      pop1_q     <= 1'b0;
      pop2_q     <= 1'b0;
    end else if (phase_i) begin
      s4_valid_q <= s3_valid_i;
      if (s3_valid_i) begin
        s4_req_q   <= s3_req_i;
        forward1_q <= match1 && (s4_kind_q == DecSend || s4_kind_q == DecSkip);
        forward2_q <= match2 && (record1_q.kind == DecSend || record1_q.kind == DecSkip);
        pop1_q     <= match1 && s4_kind_q == DecSend;
        pop2_q     <= match2 && record1_q.kind == DecSend;
      end
    end
  end

  // S4 FIRST CYCLE VIEW OF THE SUBSCRIBER
  state_entry_t                  entry;
  class_mask_t                   pause;
  class_mask_t                   backlog;
  class_mask_t                   several;  // two or more packets
  class_mask_t                   known;
  class_mask_t                   ready;
  class_mask_t                   strict_mask;
  class_mask_t                   tier_mask;
  class_mask_t                   pending;
  class_mask_t                   covered;
  class_mask_t                   fits;
  class_t                        visit;
  logic                          strict_only;
  pointer_t     [ClassSlots-1:0] head;
  length_t      [ClassSlots-1:0] head_length;
  deficit_t     [ClassSlots-1:0] deficit;
  deficit_t     [ClassSlots-1:0] deficit_now;
  length_t      [ClassSlots-1:0] shortfall;

  deficit_t     [ClassSlots-1:0] resolved_deficit;
  class_mask_t                   resolved_fits;
  rounds_t      [ClassSlots-1:0] remaining;

  always_comb begin
    entry = ram_rdata;
    if (bypass_valid_q) entry.setting[bypass_class_q] = bypass_setting_q;
  end

  assign pause = pause_i[s4_req_q.port];
  assign visit = forward1_q ? record1_q.visit : forward2_q ? record2_q.visit : entry.visit;
  assign strict_only = s4_req_q.tier == TierStrict && !s4_req_q.node_strict;

  tu_class_resolve #(
      .Classes     (Cfg.NumClasses),
      .DeficitWidth(DeficitWidth),
      .RoundsWidth (RoundsWidth)
  ) u_resolve (
      .visit_i    (record1_q.visit_before),
      .contender_i(record1_q.contender),
      .winner_i   (record1_q.winner),
      .rounds_i   (record1_q.rounds),
      .deficit_i  (record1_q.deficit),
      .quantum_i  (record1_q.quantum),
      .deficit_o  (resolved_deficit),
      .fits_o     (resolved_fits),
      .remaining_o(remaining)
  );

  for (genvar c = 0; c < ClassSlots; c++) begin : gen_view
    logic [1:0] in_flight;
    logic [SumWidth-1:0] reach;
    logic popped1;
    logic popped2;
    count_t count;

    // Pops of the decisions in S5 and S6
    assign popped1 = pop1_q && record1_q.class_id == class_t'(c);
    assign popped2 = pop2_q && record2_q.class_id == class_t'(c);
    assign in_flight = 2'(popped1) + 2'(popped2);
    assign count = row_i[c].count;
    assign backlog[c] = c < Cfg.NumClasses && count > count_t'(in_flight);  // class built
    assign several[c] = count > count_t'(in_flight) + 1'b1;

    always_comb begin
      if (popped1) begin
        head[c]        = record1_q.link.next;
        head_length[c] = record1_q.link.next_length;
        known[c]       = record1_q.link_valid;
      end else if (popped2) begin
        head[c]        = record2_q.link.next;
        head_length[c] = record2_q.link.next_length;
        known[c]       = record2_q.link_valid;
      end else begin
        head[c]        = row_i[c].head;
        head_length[c] = row_i[c].head_length;
        known[c]       = 1'b1;
      end
    end

    assign ready[c] = backlog[c] && known[c] && !pause[c];
    assign strict_mask[c] = entry.setting[c].strict;
    assign tier_mask[c] = !strict_only || strict_mask[c];

    // Deficits from the youngest decision of the subscriber still in flight
    assign pending[c] = forward1_q && record1_q.pending && record1_q.contender[c];
    assign deficit[c] = forward1_q ? record1_q.deficit[c]
        : forward2_q ? record2_q.deficit[c] : entry.deficit[c];
    assign deficit_now[c] = pending[c] ? resolved_deficit[c] : deficit[c];

    assign reach = SumWidth'(deficit[c]) + SumWidth'(entry.setting[c].quantum);
    assign covered[c] = pending[c] ? record1_q.winner[c] : deficit[c] >= DeficitWidth'(head_length[c]);
    assign fits[c] = pending[c] ? resolved_fits[c] : reach >= SumWidth'(head_length[c]);
    assign shortfall[c] = length_t'(DeficitWidth'(head_length[c]) - deficit[c] - 1'b1);
  end

  // S4 FIRST CYCLE CHOICE
  decision_e   kind;
  class_t      choice;
  logic        advance;
  class_mask_t contender;

  tu_class_pick u_pick (
      .rotate_i     (s4_req_q.rotate),
      .strict_only_i(strict_only),
      .visit_i      (visit),
      .ready_i      (ready),
      .strict_i     (strict_mask),
      .cover_i      (covered),
      .fits_i       (fits),
      .kind_o       (kind),
      .class_o      (choice),
      .advance_o    (advance),
      .contender_o  (contender)
  );

  assign link_req_valid_o = s4_valid_q && !phase_i && kind == DecSend;
  assign link_req_o = head[choice];

  // S4 FIRST CYCLE REGISTERS
  class_t                       s4_class_q;
  logic                         s4_advance_q;
  class_mask_t                  s4_contender_q;
  class_t                       s4_visit_q;
  pointer_t                     s4_pointer_q;
  length_t                      s4_length_q;
  logic                         s4_several_q;
  logic                         s4_strict_q;
  class_mask_t                  s4_ready_q;
  class_mask_t                  s4_active_q;  // backlogged and not paused
  class_mask_t                  s4_paused_q;
  class_mask_t                  s4_known_q;
  deficit_t    [ClassSlots-1:0] s4_deficit_q;
  quantum_t    [ClassSlots-1:0] s4_quantum_q;
  recip_t      [ClassSlots-1:0] s4_recip_q;
  length_t     [ClassSlots-1:0] s4_head_length_q;
  length_t     [ClassSlots-1:0] s4_shortfall_q;
  rounds_t     [ClassSlots-1:0] s4_rounds_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_kind_q        <= DecIdle;
      s4_class_q       <= '0;
      s4_advance_q     <= 1'b0;
      s4_contender_q   <= '0;
      s4_visit_q       <= '0;
      s4_pointer_q     <= '0;
      s4_length_q      <= '0;
      s4_several_q     <= 1'b0;
      s4_strict_q      <= 1'b0;
      s4_ready_q       <= '0;
      s4_active_q      <= '0;
      s4_paused_q      <= '0;
      s4_known_q       <= '0;
      s4_deficit_q     <= '0;
      s4_quantum_q     <= '0;
      s4_recip_q       <= '0;
      s4_head_length_q <= '0;
      s4_shortfall_q   <= '0;
      s4_rounds_q      <= '0;
    end else if (s4_valid_q && !phase_i) begin
      s4_kind_q      <= kind;
      s4_class_q     <= choice;
      s4_advance_q   <= advance;
      s4_contender_q <= contender;
      s4_visit_q     <= visit;
      s4_pointer_q   <= head[choice];
      s4_length_q    <= head_length[choice];
      s4_several_q   <= several[choice];
      s4_strict_q    <= strict_mask[choice];
      s4_ready_q     <= ready & tier_mask;
      s4_active_q    <= backlog & ~pause & tier_mask;
      s4_paused_q    <= backlog & pause & tier_mask;
      s4_known_q     <= pending;
      for (int c = 0; c < ClassSlots; c++) begin
        s4_deficit_q[c]     <= deficit_now[c];
        s4_quantum_q[c]     <= entry.setting[c].quantum;
        s4_recip_q[c]       <= entry.setting[c].recip;
        s4_head_length_q[c] <= head_length[c];
        s4_shortfall_q[c]   <= shortfall[c];
        s4_rounds_q[c]      <= remaining[c];
      end
    end
  end

  // S4 SECOND CYCLE ROUNDS OF A SKIP
  rounds_t     [ClassSlots-1:0] rounds;
  class_mask_t                  winner;
  class_t                       winner_class;

  tu_class_rounds #(
      .Classes    (Cfg.NumClasses),
      .RoundsWidth(RoundsWidth)
  ) u_rounds (
      .visit_i       (s4_visit_q),
      .contender_i   (s4_contender_q),
      .shortfall_i   (s4_shortfall_q),
      .recip_i       (s4_recip_q),
      .known_i       (s4_known_q),
      .known_rounds_i(s4_rounds_q),
      .rounds_o      (rounds),
      .winner_o      (winner)
  );

  always_comb begin
    winner_class = '0;
    for (int c = 0; c < ClassSlots; c++) begin
      if (winner[c]) winner_class = class_t'(c);
    end
  end

  // S4 SECOND CYCLE STATE AFTER A SEND
  deficit_t    [ClassSlots-1:0] post_deficit;
  class_mask_t                  passed;
  class_t                       choice_position;
  logic                         sent;

  assign sent = s4_kind_q == DecSend;
  assign choice_position = s4_class_q - s4_visit_q - 1'b1;

  for (genvar c = 0; c < ClassSlots; c++) begin : gen_post
    logic [SumWidth-1:0] reach;
    logic [SumWidth-1:0] left;
    class_t position;

    assign position = class_t'(c) - s4_visit_q - 1'b1;
    assign passed[c] = sent && s4_advance_q && s4_contender_q[c] && position < choice_position;
    assign reach = SumWidth'(s4_deficit_q[c]) + (s4_advance_q ? SumWidth'(s4_quantum_q[c]) : '0);
    assign left = reach - SumWidth'(s4_head_length_q[c]);

    // A strict class keeps no deficit, and a class that empties loses its deficit.
    always_comb begin
      post_deficit[c] = s4_deficit_q[c];
      if (passed[c]) begin
        post_deficit[c] = DeficitWidth'(reach);
      end else if (sent && s4_class_q == class_t'(c)) begin
        if (s4_strict_q || !s4_several_q) begin
          post_deficit[c] = '0;
        end else if (left > DeficitLimit) begin
          post_deficit[c] = DeficitWidth'(DeficitLimit);
        end else begin
          post_deficit[c] = DeficitWidth'(left);
        end
      end
    end
  end

  // S4 SECOND CYCLE RESPONSE
  class_mask_t sent_mask;
  class_mask_t ready_after;
  class_mask_t active_after;
  class_rsp_t  response;

  assign sent_mask = sent ? class_mask_t'(1) << s4_class_q : '0;
  assign ready_after = (s4_ready_q & ~sent_mask) | (s4_several_q ? sent_mask : '0);
  assign active_after = (s4_active_q & ~sent_mask) | (s4_several_q ? sent_mask : '0);

  always_comb begin
    response = '0;
    response.kind = s4_kind_q;
    response.tier_drained = ready_after == '0;
    response.tier_paused = ready_after == '0 && active_after == '0 && s4_paused_q != '0;
    response.paused_classes = s4_paused_q;
    if (sent) begin
      response.class_id = s4_class_q;
      response.pointer = s4_pointer_q;
      response.length = s4_length_q;
      response.link = link_i;
      response.link_valid = s4_several_q;
      response.strict = s4_strict_q;
    end else if (s4_kind_q == DecSkip) begin
      response.class_id = winner_class;
    end
  end

  // RESPONSE AND RECORDS
  logic       s4_out_valid_q;
  class_rsp_t s4_rsp_q;
  record_t    record;

  always_comb begin
    record              = '0;
    record.valid        = s4_valid_q && !s4_kill_i;
    record.subscriber   = s4_req_q.subscriber;
    record.kind         = s4_kind_q;
    record.class_id     = response.class_id;
    record.link         = link_i;
    record.link_valid   = s4_several_q;
    record.visit        = s4_visit_q;
    record.deficit      = post_deficit;
    record.visit_before = s4_visit_q;
    record.contender    = s4_contender_q;
    record.winner       = winner;
    record.rounds       = rounds;
    record.quantum      = s4_quantum_q;
    if (sent && s4_advance_q) record.visit = s4_class_q;
    if (s4_kind_q == DecSkip) begin
      record.visit   = winner_class;
      record.pending = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_out_valid_q <= 1'b0;
      s4_rsp_q       <= '0;
      record1_q      <= '0;
      record2_q      <= '0;
    end else if (phase_i) begin
      s4_out_valid_q <= s4_valid_q && !s4_kill_i;
      if (s4_valid_q) s4_rsp_q <= response;
      record1_q <= record;
      record2_q <= '{
          valid: record1_q.valid && !s5_squash_i,
          subscriber: record1_q.subscriber,
          kind: record1_q.kind,
          class_id: record1_q.class_id,
          link: record1_q.link,
          link_valid: record1_q.link_valid,
          visit: record1_q.visit,
          deficit: record1_q.deficit
      };
    end else begin
      if (record1_q.pending) begin
        record1_q.deficit <= resolved_deficit;
        record1_q.pending <= 1'b0;
      end
    end
  end

  assign s4_valid_o = s4_out_valid_q;
  assign s4_rsp_o   = s4_rsp_q;

  // RAM PORTS
  logic commit_write;

  assign commit_write = commit_valid_i && record2_q.valid
      && (record2_q.kind == DecSend || record2_q.kind == DecSkip);

  assign ram_re = s3_valid_i || table_read;
  assign ram_raddr = s3_valid_i ? address_t'(s3_req_i.subscriber) : address_t'(table_subscriber);

  always_comb begin
    ram_we    = 1'b0;
    ram_waddr = '0;
    ram_wdata = '0;
    ram_wmask = '0;
    if (init_valid) begin
      ram_we    = 1'b1;
      ram_waddr = init_address;
      ram_wdata = init_entry;
      ram_wmask = '1;
    end else if (commit_write) begin
      ram_we            = 1'b1;
      ram_waddr         = address_t'(record2_q.subscriber);
      ram_wdata.visit   = record2_q.visit;
      ram_wdata.deficit = record2_q.deficit;
      ram_wmask.visit   = '1;
      ram_wmask.deficit = '1;
    end else if (table_write) begin
      ram_we                         = 1'b1;
      ram_waddr                      = address_t'(table_subscriber);
      ram_wdata.setting[table_class] = write_setting;
      ram_wmask.setting[table_class] = '1;
    end
  end

  // The commit is matched to its record by position. Request fields that the
  // class level has no use for are collected here.
  logic unused;
  assign unused = ^{commit_i, table_q.table_id, table_q.clear, table_entry.reserved, s4_req_q.group};

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  a_node_takes_class_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) node_taken_i |-> node_wait_q);

  a_s3_in_phase_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_i |-> phase_i && init_done);

  a_commit_in_phase_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_valid_i |-> !phase_i);

  a_commit_matches_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_valid_i |-> record2_q.valid && record2_q.subscriber == commit_i.subscriber
                         && record2_q.kind == commit_i.kind);

  a_every_survivor_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !phase_i && record2_q.valid |-> commit_valid_i);

  a_commit_not_with_table_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(commit_write && table_write));

  a_response_held_through_s5 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s4_valid_o && !phase_i |=> s4_valid_o);

  a_link_request_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_req_valid_o |-> ready[choice] && tier_mask[choice]);

  a_table_request_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_req_valid_i && table_req_i.table_id == TableClass |-> !table_busy_q && !table_read_q);

  // The configuration unit refuses a bad quantum before a write is sent.
  a_table_write_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_write |-> table_quantum_ok);

  a_table_response_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_rsp_valid_o |-> $past(
      table_busy_q
  ) || $past(
      table_read_q
  ) || $past(
      table_rsp_valid_q && node_wait_q
  ));

  a_table_response_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_rsp_valid_o |=> !table_rsp_valid_o);

  a_skip_needs_two_rounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_q && phase_i && s4_kind_q == DecSkip |-> $onehot(
      winner
  ) && rounds[winner_class] >= 2);

  for (genvar c = 0; c < ClassSlots; c++) begin : gen_invariants
    a_idle_deficit_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        s4_valid_q && !phase_i && !backlog[c] |-> deficit_now[c] == '0);

    a_passed_below_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        s4_valid_q && phase_i && passed[c] |-> post_deficit[c] < DeficitWidth'(s4_head_length_q[c]));
  end
`endif

endmodule

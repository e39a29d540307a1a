// Buffer accounting, thresholds and WRED for the admission stage.
module tu_admit_check
  import tu_pkg::*;
#(
    parameter tu_cfg_t Cfg = TuProductCfg,
    parameter type release_t = tu_pkg::release_t,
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

    // E1 INTAKE
    input logic step_i,  // one step of the random source per descriptor taken

    // E2 PROFILES AND PORT
    input logic  [3:0] e2_threshold_profile_i,
    input logic  [3:0] e2_wred_profile_i,
    input port_t       e2_port_i,

    // E3 OCCUPANCY READ
    input logic   e3_read_i,
    input queue_t e3_queue_i,

    // E4 DECISION IN PHASE 1
    input  logic         e4_valid_i,    // no reason 1 or 2
    input  logic         e4_policed_i,
    input  queue_t       e4_queue_i,
    input  port_t        e4_port_i,
    input  length_t      e4_length_i,
    input  color_e       e4_color_i,
    output drop_reason_e e4_reason_o,

    // RELEASES AT APPLY
    input logic     release_valid_i,
    input release_t release_i
);

  localparam int unsigned NumQueues = Cfg.NumSubscribers * ClassSlots;
  localparam int unsigned QueueAddrWidth = width_of(NumQueues);
  localparam int unsigned BytesWidth = 30;  // 65,536 x 9,216 B fits
  localparam int unsigned SpanWidth = 24;
  localparam int unsigned HalfSpan = SpanWidth / 2;
  localparam int unsigned RandomWidth = 16;
  localparam int unsigned InUseWidth = $clog2(Cfg.NumDescriptors + 1);
  localparam int unsigned NumThresholdProfiles = Cfg.NumThresholdProfiles;
  localparam int unsigned NumWredProfiles = Cfg.NumWredProfiles;
  localparam int unsigned ThresholdIndexWidth = width_of(NumThresholdProfiles);
  localparam int unsigned WredIndexWidth = width_of(NumWredProfiles);
  localparam int unsigned NumColors = 3;
  localparam int unsigned AlphaOne = 8;  // alpha = 2^(exponent - 8)
  localparam logic [RandomWidth-1:0] RandomSeed = 16'hACE1;

  typedef logic [QueueAddrWidth-1:0] queue_addr_t;
  typedef logic [ThresholdIndexWidth-1:0] threshold_index_t;
  typedef logic [WredIndexWidth-1:0] wred_index_t;
  typedef logic [BytesWidth-1:0] bytes_t;
  typedef logic signed [BytesWidth+1:0] signed_bytes_t;
  typedef logic [SpanWidth-1:0] span_t;
  typedef logic [RandomWidth-1:0] random_t;
  typedef logic [InUseWidth-1:0] in_use_t;
  typedef logic [3:0] weight_t;
  typedef logic [3:0] alpha_t;
  typedef logic [HalfSpan+RandomWidth-1:0] span_partial_t;
  typedef logic [BytesWidth+23:0] scaled_t;  // buffer or queue bytes shifted for the dynamic limit

  localparam bytes_t NoLimit = '1;
  localparam in_use_t AllDescriptors = in_use_t'(Cfg.NumDescriptors);

  typedef struct packed {
    bytes_t admitted;  // running total modulo 2^30
    bytes_t average;
  } arrival_entry_t;

  typedef struct packed {
    bytes_t min;
    bytes_t max;
    span_t  span;
  } wred_entry_t;

  // Table entries as laid out in the data words
  typedef struct packed {
    logic [90:0] reserved1;
    logic        dynamic;
    alpha_t      alpha;
    logic [1:0]  reserved0;
    bytes_t      limit;
  } threshold_word_t;

  typedef struct packed {
    logic [39:0] reserved2;
    span_t       span;
    logic [1:0]  reserved1;
    bytes_t      max;
    logic [1:0]  reserved0;
    bytes_t      min;
  } wred_word_t;

  logic phase0;
  logic phase1;

  assign phase0 = !phase_i;
  assign phase1 = phase_i;

  // INITIALIZATION
  logic        init_valid;
  queue_addr_t init_addr;
  logic        init_done;

  tu_init_sweep #(
      .Entries(NumQueues)
  ) u_init (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_o(init_valid),
      .addr_o (init_addr),
      .done_o (init_done)
  );

  assign init_done_o = init_done;

  // THRESHOLD AND WRED TABLES
  bytes_t                 static_limit_q        [NumThresholdProfiles];
  alpha_t                 alpha_q               [NumThresholdProfiles];
  logic                   dynamic_q             [NumThresholdProfiles];
  bytes_t                 port_limit_q          [            MaxPorts];
  bytes_t                 buffer_size_q;
  wred_entry_t            wred_q                [     NumWredProfiles] [NumColors];
  weight_t                weight_q              [     NumWredProfiles];

  logic                   table_rsp_q;
  table_rsp_t             table_rsp_data_q;
  logic                   table_threshold;
  logic                   table_wred;
  logic             [5:0] table_slot;
  logic             [3:0] table_profile;
  logic             [1:0] table_color;
  threshold_index_t       table_threshold_index;
  wred_index_t            table_wred_index;
  threshold_index_t       e2_threshold_index;
  wred_index_t            e2_wred_index;
  threshold_word_t        threshold_word;
  wred_word_t             wred_word;

  assign table_threshold = table_req_valid_i && table_req_i.table_id == TableThreshold;
  assign table_wred = table_req_valid_i && table_req_i.table_id == TableWred;
  assign table_slot = table_req_i.index[5:0];
  assign table_profile = table_slot[5:2];
  assign table_color = table_slot[1:0];

  // A build with fewer profiles has no entry at the higher profile numbers, and the
  // configuration unit refuses them, so only the low index bits are decoded.
  assign table_threshold_index = threshold_index_t'(table_slot[3:0]);
  assign table_wred_index = wred_index_t'(table_profile);
  assign e2_threshold_index = threshold_index_t'(e2_threshold_profile_i);
  assign e2_wred_index = wred_index_t'(e2_wred_profile_i);
  assign threshold_word = threshold_word_t'(table_req_i.data);
  assign wred_word = wred_word_t'(table_req_i.data);

  // Every value is taken, so a check is answered and writes nothing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumThresholdProfiles; p++) begin
        static_limit_q[p] <= NoLimit;
        alpha_q[p] <= alpha_t'(AlphaOne);
        dynamic_q[p] <= 1'b0;
      end
      for (int p = 0; p < NumWredProfiles; p++) begin
        weight_q[p] <= '0;
        for (int c = 0; c < NumColors; c++) begin
          wred_q[p][c] <= '{min: NoLimit, max: NoLimit, span: '0};
        end
      end
      for (int p = 0; p < MaxPorts; p++) begin
        port_limit_q[p] <= NoLimit;
      end
      buffer_size_q <= NoLimit;
    end else if (table_req_i.write && !table_req_i.check) begin
      if (table_threshold && table_slot < 6'd16) begin
        static_limit_q[table_threshold_index] <= threshold_word.limit;
        alpha_q[table_threshold_index] <= threshold_word.alpha;
        dynamic_q[table_threshold_index] <= threshold_word.dynamic;
      end else if (table_threshold && table_slot < 6'd32) begin
        port_limit_q[table_slot[3:0]] <= threshold_word.limit;
      end else if (table_threshold) begin
        buffer_size_q <= threshold_word.limit;
      end
      if (table_wred && table_color == 2'd3) begin
        weight_q[table_wred_index] <= weight_t'(table_req_i.data[3:0]);
      end else if (table_wred) begin
        wred_q[table_wred_index][table_color] <= '{
            min: wred_word.min,
            max: wred_word.max,
            span: wred_word.span
        };
      end
    end
  end

  // Reads answer from the entry as it was before a write in the same request.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_rsp_q <= 1'b0;
    end else begin
      table_rsp_q <= table_threshold || table_wred;
    end
  end

  always_ff @(posedge clk_i) begin
    table_rsp_data_q.status <= TableOk;
    table_rsp_data_q.data   <= '0;
    if (table_threshold && table_slot < 6'd16) begin
      table_rsp_data_q.data <= TableDataWidth'(threshold_word_t
'{
          limit: static_limit_q[table_threshold_index],
          alpha: alpha_q[table_threshold_index],
          dynamic: dynamic_q[table_threshold_index],
          default: '0
      }
      );
    end else if (table_threshold && table_slot < 6'd32) begin
      table_rsp_data_q.data <= TableDataWidth'(port_limit_q[table_slot[3:0]]);
    end else if (table_threshold) begin
      table_rsp_data_q.data <= TableDataWidth'(buffer_size_q);
    end else if (table_wred && table_color == 2'd3) begin
      table_rsp_data_q.data <= TableDataWidth'(weight_q[table_wred_index]);
    end else if (table_wred) begin
      table_rsp_data_q.data <= TableDataWidth'(wred_word_t
'{
          min: wred_q[table_wred_index][table_color].min,
          max: wred_q[table_wred_index][table_color].max,
          span: wred_q[table_wred_index][table_color].span,
          default: '0
      }
      );
    end
    if (table_req_i.write) begin
      table_rsp_data_q.data <= '0;
    end
  end

  assign table_rsp_valid_o = table_rsp_q;
  assign table_rsp_o = table_rsp_data_q;

  // RANDOM SOURCE
  random_t random_q;
  random_t e1_random_q;
  random_t e2_random_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      random_q <= RandomSeed;
    end else if (step_i) begin
      random_q <= {random_q[14:0], random_q[15] ^ random_q[13] ^ random_q[12] ^ random_q[10]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      e1_random_q <= random_q;
    end
    if (phase1) begin
      e2_random_q <= e1_random_q;
    end
  end

  // E3 SNAPSHOT
  // Every table field that the descriptor uses is copied at the end of E2, so a table write
  // is seen whole or not at all.
  wred_entry_t e3_wred_q       [NumColors];
  weight_t     e3_weight_q;
  bytes_t      e3_static_q;
  alpha_t      e3_alpha_q;
  logic        e3_dynamic_q;
  bytes_t      e3_port_limit_q;
  bytes_t      e3_size_q;
  random_t     e3_random_q;

  always_ff @(posedge clk_i) begin
    if (phase1) begin
      for (int c = 0; c < NumColors; c++) begin
        e3_wred_q[c] <= wred_q[e2_wred_index][c];
      end
      e3_weight_q <= weight_q[e2_wred_index];
      e3_static_q <= static_limit_q[e2_threshold_index];
      e3_alpha_q <= alpha_q[e2_threshold_index];
      e3_dynamic_q <= dynamic_q[e2_threshold_index];
      e3_port_limit_q <= port_limit_q[e2_port_i];
      e3_size_q <= buffer_size_q;
      e3_random_q <= e2_random_q;
    end
  end

  // E3 RANDOM THRESHOLDS
  // X = r x span / 2^16 is formed from two 16 x 12 products in phase 0 and summed with min
  // in phase 1, giving T = min + X for each color.
  span_partial_t span_low_q      [NumColors];
  span_partial_t span_high_q     [NumColors];
  bytes_t        random_threshold[NumColors];

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumColors; c++) begin
      span_low_q[c]  <= e3_random_q * e3_wred_q[c].span[HalfSpan-1:0];
      span_high_q[c] <= e3_random_q * e3_wred_q[c].span[SpanWidth-1:HalfSpan];
    end
  end

  always_comb begin
    for (int c = 0; c < NumColors; c++) begin
      logic [SpanWidth+RandomWidth-1:0] product;
      logic [BytesWidth:0] sum;
      product = (SpanWidth + RandomWidth)'(span_low_q[c]) +
          ((SpanWidth + RandomWidth)'(span_high_q[c]) << HalfSpan);
      sum = (BytesWidth + 1)'(e3_wred_q[c].min) + (BytesWidth + 1)'(product >> RandomWidth);
      random_threshold[c] = sum[BytesWidth] ? NoLimit : sum[BytesWidth-1:0];
    end
  end

  // E4 FIELDS
  bytes_t  e4_threshold_q  [NumColors];
  bytes_t  e4_max_q        [NumColors];
  weight_t e4_weight_q;
  bytes_t  e4_static_q;
  alpha_t  e4_alpha_q;
  logic    e4_dynamic_q;
  bytes_t  e4_port_limit_q;
  bytes_t  e4_size_q;

  always_ff @(posedge clk_i) begin
    if (phase1) begin
      for (int c = 0; c < NumColors; c++) begin
        e4_threshold_q[c] <= random_threshold[c];
        e4_max_q[c] <= e3_wred_q[c].max;
      end
      e4_weight_q <= e3_weight_q;
      e4_static_q <= e3_static_q;
      e4_alpha_q <= e3_alpha_q;
      e4_dynamic_q <= e3_dynamic_q;
      e4_port_limit_q <= e3_port_limit_q;
      e4_size_q <= e3_size_q;
    end
  end

  // OCCUPANCY RAMS
  // Arrivals own the admitted totals and averages, releases own the released totals, so no
  // write of one can overwrite the other. A queue holds admitted - released bytes.
  arrival_entry_t arrival_rdata;
  logic           arrival_we;
  queue_addr_t    arrival_waddr;
  arrival_entry_t arrival_wdata;
  bytes_t         released_rdata;
  logic           released_re;
  queue_addr_t    released_raddr;
  logic           released_we;
  queue_addr_t    released_waddr;
  bytes_t         released_wdata;

  // A release is taken in phase 1, read in phase 0 and written in the next phase 1.
  logic           release_read_q;
  logic           release_write_q;
  release_t       release_q;
  bytes_t         release_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_read_q  <= 1'b0;
      release_write_q <= 1'b0;
    end else begin
      release_read_q  <= release_valid_i;
      release_write_q <= release_read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_valid_i) begin
      release_q <= release_i;
    end
  end

  assign release_total = released_rdata + bytes_t'(release_q.length);

  assign released_re = release_read_q || (phase1 && e3_read_i);
  assign released_raddr = release_read_q ? queue_addr_t'(release_q.queue)
                                         : queue_addr_t'(e3_queue_i);
  assign released_we = init_valid || release_write_q;
  assign released_waddr = init_valid ? init_addr : queue_addr_t'(release_q.queue);
  assign released_wdata = init_valid ? '0 : release_total;

  tu_ram_1r1w #(
      .Depth(NumQueues),
      .Width(BytesWidth)
  ) u_released_ram (
      .clk_i  (clk_i),
      .re_i   (released_re),
      .raddr_i(released_raddr),
      .rdata_o(released_rdata),
      .we_i   (released_we),
      .waddr_i(released_waddr),
      .wdata_i(released_wdata),
      .wmask_i('1)
  );

  tu_ram_1r1w #(
      .Depth(NumQueues),
      .Width($bits(arrival_entry_t))
  ) u_arrival_ram (
      .clk_i  (clk_i),
      .re_i   (phase1 && e3_read_i),
      .raddr_i(queue_addr_t'(e3_queue_i)),
      .rdata_o(arrival_rdata),
      .we_i   (arrival_we),
      .waddr_i(arrival_waddr),
      .wdata_i(arrival_wdata),
      .wmask_i('1)
  );

  // LAST WRITES
  // The E3 read shares its cycle with the write of the arrival one slot ahead and with a
  // release write, so both are kept for E4 to use in place of the RAM data.
  logic           last_arrival_valid_q;
  queue_t         last_arrival_queue_q;
  arrival_entry_t last_arrival_q;
  logic           last_release_valid_q;
  queue_t         last_release_queue_q;
  bytes_t         last_release_q;

  // COUNTS
  bytes_t         buffer_bytes_q;
  bytes_t         port_bytes_q         [MaxPorts];
  in_use_t        in_use_q;

  // E4 PHASE 0
  // Every sum that phase 1 needs is formed here, both ways round where it depends on the
  // admission outcome, so phase 1 only compares and selects.
  arrival_entry_t current;
  bytes_t         released;
  bytes_t         queue_bytes;
  bytes_t         release_length;
  logic           release_same_port;

  typedef struct packed {
    logic                empty;
    bytes_t              average;
    bytes_t              admitted;
    signed_bytes_t       gap;                // Q - A
    logic [BytesWidth:0] queue_sum;          // Q + L
    logic [BytesWidth:0] buffer_sum;         // S + L
    logic [BytesWidth:0] port_sum;           // P + L
    scaled_t             free_scaled;        // F x 2^e
    logic                no_descriptor;
    bytes_t              buffer_admit;
    bytes_t              buffer_keep;
    bytes_t              port_admit;
    bytes_t              port_keep;
    bytes_t              release_port_keep;
  } e4_sums_t;

  e4_sums_t      sums;
  e4_sums_t      sums_q;
  signed_bytes_t threshold_gap  [NumColors];  // min + X - A
  signed_bytes_t max_gap        [NumColors];  // max - A
  signed_bytes_t threshold_gap_q[NumColors];
  signed_bytes_t max_gap_q      [NumColors];

  always_comb begin
    current = arrival_rdata;
    if (last_arrival_valid_q && last_arrival_queue_q == e4_queue_i) begin
      current = last_arrival_q;
    end
    released = released_rdata;
    if (last_release_valid_q && last_release_queue_q == e4_queue_i) begin
      released = last_release_q;
    end
  end

  assign queue_bytes = current.admitted - released;
  assign release_length = release_read_q ? bytes_t'(release_q.length) : '0;
  assign release_same_port = release_read_q && release_q.port == e4_port_i;

  always_comb begin
    bytes_t free;
    free = buffer_size_minus(e4_size_q, buffer_bytes_q);
    sums.empty = queue_bytes == '0;
    sums.average = current.average;
    sums.admitted = current.admitted;
    sums.gap = signed_bytes_t'(current.admitted) - signed_bytes_t'(released) -
        signed_bytes_t'(current.average);
    sums.queue_sum = (BytesWidth + 1)'(queue_bytes) + (BytesWidth + 1)'(e4_length_i);
    sums.buffer_sum = (BytesWidth + 1)'(buffer_bytes_q) + (BytesWidth + 1)'(e4_length_i);
    sums.port_sum = (BytesWidth + 1)'(port_bytes_q[e4_port_i]) + (BytesWidth + 1)'(e4_length_i);
    sums.free_scaled = scaled_t'(free) << e4_alpha_q;
    sums.no_descriptor = in_use_q == AllDescriptors;
    sums.buffer_admit = buffer_bytes_q + bytes_t'(e4_length_i) - release_length;
    sums.buffer_keep = buffer_bytes_q - release_length;
    sums.port_admit = port_bytes_q[e4_port_i] + bytes_t'(e4_length_i) -
        (release_same_port ? release_length : '0);
    sums.port_keep = port_bytes_q[e4_port_i] - (release_same_port ? release_length : '0);
    sums.release_port_keep = port_bytes_q[release_q.port] - release_length;
    for (int c = 0; c < NumColors; c++) begin
      threshold_gap[c] = signed_bytes_t'(e4_threshold_q[c]) - signed_bytes_t'(current.average);
      max_gap[c] = signed_bytes_t'(e4_max_q[c]) - signed_bytes_t'(current.average);
    end
  end

  function automatic bytes_t buffer_size_minus(bytes_t size, bytes_t held);
    return (held > size) ? '0 : size - held;
  endfunction

  always_ff @(posedge clk_i) begin
    if (phase0) begin
      sums_q <= sums;
      threshold_gap_q <= threshold_gap;
      max_gap_q <= max_gap;
    end
  end

  // E4 PHASE 1
  // A restarted average is zero, which the step -A gives.
  signed_bytes_t                 step;
  bytes_t                        new_average;
  logic          [NumColors-1:0] wred_drop;
  logic                          wred_color_drop;
  logic                          dynamic_drop;
  drop_reason_e                  reason;
  logic                          decide;
  logic                          admit;

  assign step = sums_q.empty ? -signed_bytes_t'(sums_q.average) : sums_q.gap >>> e4_weight_q;
  assign new_average = sums_q.average + bytes_t'(step);

  always_comb begin
    for (int c = 0; c < NumColors; c++) begin
      wred_drop[c] = step >= max_gap_q[c] || step > threshold_gap_q[c];
    end
  end

  always_comb begin
    unique case (e4_color_i)
      ColorGreen: wred_color_drop = wred_drop[0];
      ColorYellow: wred_color_drop = wred_drop[1];
      default: wred_color_drop = wred_drop[2];
    endcase
  end

  assign dynamic_drop = e4_dynamic_q &&
      (scaled_t'(sums_q.queue_sum) << AlphaOne) > sums_q.free_scaled;

  always_comb begin
    reason = DropNone;
    if (sums_q.no_descriptor) begin
      reason = DropNoDescriptor;
    end else if (sums_q.buffer_sum > (BytesWidth + 1)'(e4_size_q)) begin
      reason = DropBufferFull;
    end else if (sums_q.port_sum > (BytesWidth + 1)'(e4_port_limit_q)) begin
      reason = DropPortLimit;
    end else if (sums_q.queue_sum > (BytesWidth + 1)'(e4_static_q)) begin
      reason = DropQueueLimit;
    end else if (dynamic_drop) begin
      reason = DropDynamicLimit;
    end else if (wred_color_drop) begin
      reason = DropWred;
    end
  end

  assign e4_reason_o = reason;
  assign decide = phase1 && e4_valid_i && !e4_policed_i;
  assign admit = decide && reason == DropNone;

  assign arrival_we = init_valid || decide;
  assign arrival_waddr = init_valid ? init_addr : queue_addr_t'(e4_queue_i);
  always_comb begin
    arrival_wdata = '0;
    if (!init_valid) begin
      arrival_wdata.admitted = admit ? sums_q.admitted + bytes_t'(e4_length_i) : sums_q.admitted;
      arrival_wdata.average  = new_average;
    end
  end

  // COUNT UPDATES
  // Releases reach the counts in the cycle of their RAM write, which is also phase 1.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_arrival_valid_q <= 1'b0;
      last_release_valid_q <= 1'b0;
      buffer_bytes_q <= '0;
      in_use_q <= '0;
      for (int p = 0; p < MaxPorts; p++) begin
        port_bytes_q[p] <= '0;
      end
    end else begin
      if (decide) begin
        last_arrival_valid_q <= 1'b1;
      end
      if (release_write_q) begin
        last_release_valid_q <= 1'b1;
      end

      if (phase1) begin
        buffer_bytes_q <= admit ? sums_q.buffer_admit : sums_q.buffer_keep;
        if (release_write_q) begin
          port_bytes_q[release_q.port] <= sums_q.release_port_keep;
        end
        if (decide) begin
          port_bytes_q[e4_port_i] <= admit ? sums_q.port_admit : sums_q.port_keep;
        end
      end

      if (admit && !release_write_q) begin
        in_use_q <= in_use_q + 1'b1;
      end else if (release_write_q && !admit) begin
        in_use_q <= in_use_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide) begin
      last_arrival_queue_q <= e4_queue_i;
      last_arrival_q <= arrival_wdata;
    end
    if (release_write_q) begin
      last_release_queue_q <= release_q.queue;
      last_release_q <= release_total;
    end
  end

  logic unused;
  assign unused = ^{e3_queue_i, table_req_i.index, table_req_i.clear, e2_threshold_profile_i,
                    e2_wred_profile_i, threshold_word.reserved0,
                    threshold_word.reserved1, wred_word.reserved0, wred_word.reserved1,
                    wred_word.reserved2, sums_q.buffer_sum[BytesWidth], e4_size_q};

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  release_in_phase1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_valid_i |-> phase1);

  release_once_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_valid_i |=> !release_valid_i);

  release_of_held_descriptor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_write_q |-> in_use_q != '0);

  release_within_held_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_write_q |-> bytes_t'(release_q.length) <= buffer_bytes_q &&
      bytes_t'(release_q.length) <= port_bytes_q[release_q.port]);

  in_use_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_use_q <= AllDescriptors);

  decision_in_phase1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decide |-> init_done);

  no_release_during_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_valid |-> !release_write_q);

  threshold_profile_built :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_threshold && table_slot < 6'd16 |-> 32'(table_slot) < NumThresholdProfiles);

  wred_profile_built :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_wred |-> 32'(table_profile) < NumWredProfiles);

  // COVER POINTS
  c_average_above_max_on_empty :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      decide && sums_q.empty && sums_q.average >= e4_max_q[0]);

  c_release_meets_arrival :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      decide && release_write_q && release_q.queue == e4_queue_i);

  c_consecutive_arrivals :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      decide && last_arrival_valid_q && last_arrival_queue_q == e4_queue_i);
`endif

endmodule

// Bank of two-rate three-color meters with lazy refill and a refresh sweep.
module tu_meter
  import tu_pkg::*;
#(
    parameter tu_cfg_t Cfg = TuProductCfg,
    parameter type meter_req_t = tu_pkg::meter_req_t,
    parameter type meter_rsp_t = tu_pkg::meter_rsp_t,
    parameter type table_req_t = tu_pkg::table_req_t,
    parameter type table_rsp_t = tu_pkg::table_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     phase_i,
    output logic     init_done_o,
    input  control_t control_i,

    // ARRIVALS
    input  logic       req_valid_i,
    input  meter_req_t req_i,
    output logic       rsp_valid_o,
    output meter_rsp_t rsp_o,

    // TABLE ACCESS
    input  logic       table_req_valid_i,
    input  table_req_t table_req_i,
    output logic       table_rsp_valid_o,
    output table_rsp_t table_rsp_o
);

  localparam int unsigned NumMeters = Cfg.NumMeters;
  localparam int unsigned AddrWidth = width_of(NumMeters);
  localparam int unsigned StampWidth = 20;
  localparam int unsigned RateWidth = 32;  // bytes per tick, 20 fraction bits
  localparam int unsigned FractionBits = 20;
  localparam int unsigned BurstWidth = 21;  // whole bytes, up to 1 MB
  localparam int unsigned BucketWidth = BurstWidth + FractionBits;
  localparam int unsigned HalfRate = RateWidth / 2;
  localparam int unsigned PartialWidth = StampWidth + HalfRate;
  localparam int unsigned ProductWidth = StampWidth + RateWidth;
  localparam int unsigned MinBurst = 1500;
  localparam int unsigned MaxBurst = 1 << 20;
  localparam int unsigned History = 4;  // operations between a read and the write it misses

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [StampWidth-1:0] stamp_t;
  typedef logic [RateWidth-1:0] rate_t;
  typedef logic [BurstWidth-1:0] burst_t;
  typedef logic [BucketWidth-1:0] bucket_t;
  typedef logic [PartialWidth-1:0] partial_t;

  typedef struct packed {
    rate_t  cir;
    rate_t  pir;
    burst_t cbs;
    burst_t pbs;
    logic   aware;
    logic   police;
  } config_t;

  typedef struct packed {
    bucket_t tc;
    bucket_t tp;
    stamp_t  stamp;
  } state_t;

  typedef struct packed {
    config_t cfg;
    state_t  state;
  } entry_t;

  // Table entry as laid out in the data words
  typedef struct packed {
    logic [10:0] reserved3;
    burst_t      pbs;
    logic [5:0]  reserved2;
    logic        police;
    logic        aware;
    logic [2:0]  reserved1;
    burst_t      cbs;
    rate_t       pir;
    rate_t       cir;
  } table_entry_t;

  typedef enum logic [1:0] {
    OpArrival = 2'd0,
    OpRefresh = 2'd1,
    OpRead    = 2'd2,
    OpWrite   = 2'd3
  } op_kind_e;

  typedef struct packed {
    logic     valid;
    op_kind_e kind;
    addr_t    meter;
    length_t  length;
    color_e   color;
    stamp_t   now;
  } op_t;

  // A finished operation as later operations of the same meter must see it.
  typedef struct packed {
    addr_t   meter;
    config_t cfg;
    state_t  state;
  } result_t;

  localparam int unsigned EntryWidth = $bits(entry_t);
  localparam int unsigned StateWidth = $bits(state_t);

  localparam config_t ConfigReset = '{
      cir: rate_t'(32'd2097152000),
      pir: rate_t'(32'd2097152000),
      cbs: burst_t'(MaxBurst),
      pbs: burst_t'(MaxBurst),
      aware: 1'b0,
      police: 1'b0
  };

  localparam entry_t EntryReset = '{
      cfg: ConfigReset,
      state: '{
          tc: bucket_t'(MaxBurst) << FractionBits,
          tp: bucket_t'(MaxBurst) << FractionBits,
          stamp: '0
      }
  };

  function automatic bucket_t to_bucket(burst_t bytes);
    return bucket_t'(bytes) << FractionBits;
  endfunction

  function automatic bucket_t saturate(logic [ProductWidth-1:0] product);
    return (product >> BucketWidth) != '0 ? '1 : bucket_t'(product);
  endfunction

  logic phase0;
  logic phase1;

  assign phase0 = !phase_i;
  assign phase1 = phase_i;

  // TIMESTAMP
  logic   [TickWidth-1:0] tick_used;
  stamp_t                 now;

  tu_tick #(
      .TickWidth (TickWidth),
      .MinTick   (1),
      .StampWidth(StampWidth)
  ) u_tick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .tick_i  (control_i.tick),
      .length_o(tick_used),
      .now_o   (now)
  );

  // INITIALIZATION
  logic  init_valid;
  addr_t init_addr;
  logic  init_done;

  tu_init_sweep #(
      .Entries(NumMeters)
  ) u_init (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_o(init_valid),
      .addr_o (init_addr),
      .done_o (init_done)
  );

  assign init_done_o = init_done;

  // TABLE REQUESTS
  // A write is checked over two cycles, products first and compares second, because the
  // rate limits scale with TICK. The command then waits for the next phase 1, which
  // belongs to the refresh sweep, and runs there as an operation. A write with bad fields
  // is answered without one. So is a check, with the result the write would get.
  typedef enum logic [1:0] {
    CheckIdle,
    CheckScale,
    CheckCompare,
    CheckDone
  } check_state_e;

  localparam int unsigned MinRateScale = 50_000;  // CIR x 50,000 >= TICK x 2^20 is 64 kb/s
  localparam int unsigned MaxRateScale = 125;  // PIR <= TICK x 125 x 2^18 is 100 Gb/s
  localparam int unsigned ScaledWidth = RateWidth + 16;

  check_state_e                   check_state_q;
  table_req_t                     table_q;
  table_entry_t                   table_entry;
  config_t                        table_config;
  logic         [ScaledWidth-1:0] cir_scaled_q;
  logic         [ScaledWidth-1:0] tick_floor_q;
  logic         [ScaledWidth-1:0] tick_ceiling_q;
  logic                           bursts_ok_q;
  logic                           table_fields_ok_q;
  logic                           table_issue;
  logic                           table_refuse_q;
  logic                           table_checked_q;

  assign table_entry = table_entry_t'(table_q.data);
  assign table_config = '{
          cir: table_entry.cir,
          pir: table_entry.pir,
          cbs: table_entry.cbs,
          pbs: table_entry.pbs,
          aware: table_entry.aware,
          police: table_entry.police
      };
  assign table_issue = phase1 && init_done && check_state_q == CheckDone && !table_q.check &&
      (!table_q.write || table_fields_ok_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_state_q   <= CheckIdle;
      table_refuse_q  <= 1'b0;
      table_checked_q <= 1'b0;
    end else begin
      table_refuse_q  <= 1'b0;
      table_checked_q <= 1'b0;
      unique case (check_state_q)
        CheckIdle: begin
          if (table_req_valid_i && table_req_i.table_id == TableMeter) begin
            check_state_q <= CheckScale;
          end
        end
        CheckScale: check_state_q <= CheckCompare;
        CheckCompare: check_state_q <= CheckDone;
        CheckDone: begin
          if (table_q.write && !table_fields_ok_q) begin
            check_state_q  <= CheckIdle;
            table_refuse_q <= 1'b1;
          end else if (table_q.check) begin
            check_state_q   <= CheckIdle;
            table_checked_q <= 1'b1;
          end else if (table_issue) begin
            check_state_q <= CheckIdle;
          end
        end
        default: check_state_q <= CheckIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_req_valid_i && table_req_i.table_id == TableMeter) begin
      table_q <= table_req_i;
    end
    if (check_state_q == CheckScale) begin
      cir_scaled_q <= ScaledWidth'(table_entry.cir) * ScaledWidth'(MinRateScale);
      tick_floor_q <= ScaledWidth'(tick_used) << FractionBits;
      tick_ceiling_q <= (ScaledWidth'(tick_used) * ScaledWidth'(MaxRateScale)) << (FractionBits - 2);
      bursts_ok_q <= 32'(table_entry.cbs) >= MinBurst && 32'(table_entry.cbs) <= MaxBurst &&
          32'(table_entry.pbs) >= MinBurst && 32'(table_entry.pbs) <= MaxBurst;
    end
    if (check_state_q == CheckCompare) begin
      table_fields_ok_q <= bursts_ok_q && table_entry.pir >= table_entry.cir &&
          cir_scaled_q >= tick_floor_q && ScaledWidth'(table_entry.pir) <= tick_ceiling_q;
    end
  end

  // M0 ISSUE
  // Arrivals own phase 0. Phase 1 runs a table command if one waits, else the next
  // refresh, so every meter is refilled at least once per 2 x NumMeters cycles.
  addr_t  refresh_addr_q;
  op_t    issue;
  op_t    m1_q;
  entry_t ram_rdata;

  always_comb begin
    issue = '0;
    issue.now = now;
    if (phase0) begin
      issue.valid  = req_valid_i;
      issue.kind   = OpArrival;
      issue.meter  = addr_t'(req_i.meter);
      issue.length = req_i.length;
      issue.color  = req_i.color;
    end else if (table_issue) begin
      issue.valid = 1'b1;
      issue.kind  = table_q.write ? OpWrite : OpRead;
      issue.meter = addr_t'(table_q.index);
    end else begin
      issue.valid = init_done;
      issue.kind  = OpRefresh;
      issue.meter = refresh_addr_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refresh_addr_q <= '0;
      m1_q <= '0;
    end else begin
      m1_q <= issue;
      if (issue.valid && issue.kind == OpRefresh) begin
        refresh_addr_q <= (refresh_addr_q == addr_t'(NumMeters - 1)) ? '0 : refresh_addr_q + 1'b1;
      end
    end
  end

  // DECLARATIONS
  typedef struct packed {
    config_t cfg;
    state_t  ram_state;
    stamp_t  elapsed;
  } m2_t;

  typedef struct packed {
    config_t  cfg;
    state_t   ram_state;
    partial_t cir_low;
    partial_t cir_high;
    partial_t pir_low;
    partial_t pir_high;
  } m3_t;

  typedef struct packed {
    config_t cfg;
    state_t  ram_state;
    bucket_t refill_c;
    bucket_t refill_p;
  } m4_t;

  op_t     m2_op_q;
  op_t     m3_op_q;
  op_t     m4_op_q;
  m2_t     m2_q;
  m3_t     m3_q;
  m4_t     m4_q;
  logic    done_valid_q[History];
  result_t done_q      [History];
  config_t m1_config;
  stamp_t  m1_stamp;

  // Configuration after an operation: a write carries the new fields from its M1 on.
  function automatic config_t after_config(op_kind_e kind, config_t used, config_t written);
    return (kind == OpWrite) ? written : used;
  endfunction

  // M1 ELAPSED TICKS
  // The latest operation on the same meter that the RAM read may have missed supplies the
  // stamp and configuration. Every operation refills to its own tick, so its stamp is its now.
  always_comb begin
    m1_config = ram_rdata.cfg;
    m1_stamp  = ram_rdata.state.stamp;
    if (done_valid_q[0] && done_q[0].meter == m1_q.meter) begin
      m1_config = done_q[0].cfg;
      m1_stamp  = done_q[0].state.stamp;
    end
    if (m4_op_q.valid && m4_op_q.meter == m1_q.meter) begin
      m1_config = after_config(m4_op_q.kind, m4_q.cfg, table_config);
      m1_stamp  = m4_op_q.now;
    end
    if (m3_op_q.valid && m3_op_q.meter == m1_q.meter) begin
      m1_config = after_config(m3_op_q.kind, m3_q.cfg, table_config);
      m1_stamp  = m3_op_q.now;
    end
    if (m2_op_q.valid && m2_op_q.meter == m1_q.meter) begin
      m1_config = after_config(m2_op_q.kind, m2_q.cfg, table_config);
      m1_stamp  = m2_op_q.now;
    end
  end

  // M2 AND M3 REFILL PRODUCTS
  // Each rate is split in halves so that a stage holds one 20 x 16 multiply, and M3 adds
  // the halves.
  logic [ProductWidth-1:0] product_c;
  logic [ProductWidth-1:0] product_p;

  assign product_c = ProductWidth'(m3_q.cir_low) + (ProductWidth'(m3_q.cir_high) << HalfRate);
  assign product_p = ProductWidth'(m3_q.pir_low) + (ProductWidth'(m3_q.pir_high) << HalfRate);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m2_op_q <= '0;
      m3_op_q <= '0;
      m4_op_q <= '0;
    end else begin
      m2_op_q <= m1_q;
      m3_op_q <= m2_op_q;
      m4_op_q <= m3_op_q;
    end
  end

  always_ff @(posedge clk_i) begin
    m2_q.cfg <= m1_config;
    m2_q.ram_state <= ram_rdata.state;
    m2_q.elapsed <= m1_q.now - m1_stamp;

    m3_q.cfg <= m2_q.cfg;
    m3_q.ram_state <= m2_q.ram_state;
    m3_q.cir_low <= m2_q.elapsed * m2_q.cfg.cir[HalfRate-1:0];
    m3_q.cir_high <= m2_q.elapsed * m2_q.cfg.cir[RateWidth-1:HalfRate];
    m3_q.pir_low <= m2_q.elapsed * m2_q.cfg.pir[HalfRate-1:0];
    m3_q.pir_high <= m2_q.elapsed * m2_q.cfg.pir[RateWidth-1:HalfRate];

    m4_q.cfg <= m3_q.cfg;
    m4_q.ram_state <= m3_q.ram_state;
    m4_q.refill_c <= saturate(product_c);
    m4_q.refill_p <= saturate(product_p);
  end

  // M4 COLOR AND CHARGE
  // The refill, the cap and the charge are formed side by side from three-operand sums so
  // that the bucket loop closes in one cycle for an operation one cycle behind.
  typedef logic signed [BucketWidth+2:0] wide_t;

  state_t  m4_base;
  bucket_t cap_c;
  bucket_t cap_p;
  bucket_t length_fixed;
  logic    over_c;
  logic    over_p;
  wide_t   room_c;
  wide_t   room_p;
  bucket_t tc_full;
  bucket_t tp_full;
  logic    short_c;
  logic    short_p;
  logic    red;
  logic    yellow;
  state_t  m4_state;
  config_t m4_config;

  always_comb begin
    m4_base = m4_q.ram_state;
    for (int i = History - 1; i >= 0; i--) begin
      if (done_valid_q[i] && done_q[i].meter == m4_op_q.meter) begin
        m4_base = done_q[i].state;
      end
    end
  end

  assign cap_c = to_bucket(m4_q.cfg.cbs);
  assign cap_p = to_bucket(m4_q.cfg.pbs);
  assign length_fixed = bucket_t'(m4_op_q.length) << FractionBits;

  assign over_c = wide_t'(m4_base.tc) + wide_t'(m4_q.refill_c) > wide_t'(cap_c);
  assign over_p = wide_t'(m4_base.tp) + wide_t'(m4_q.refill_p) > wide_t'(cap_p);
  assign room_c = wide_t'(m4_base.tc) + wide_t'(m4_q.refill_c) - wide_t'(length_fixed);
  assign room_p = wide_t'(m4_base.tp) + wide_t'(m4_q.refill_p) - wide_t'(length_fixed);
  assign tc_full = over_c ? cap_c : m4_base.tc + m4_q.refill_c;
  assign tp_full = over_p ? cap_p : m4_base.tp + m4_q.refill_p;
  assign short_c = over_c ? cap_c < length_fixed : room_c < 0;
  assign short_p = over_p ? cap_p < length_fixed : room_p < 0;

  assign red = short_p || (m4_q.cfg.aware && m4_op_q.color == ColorRed);
  assign yellow = !red && (short_c || (m4_q.cfg.aware && m4_op_q.color == ColorYellow));

  always_comb begin
    m4_state.stamp = m4_op_q.now;
    m4_state.tc = tc_full;
    m4_state.tp = tp_full;
    if (m4_op_q.kind == OpArrival && !red) begin
      m4_state.tp = over_p ? cap_p - length_fixed : bucket_t'(room_p);
      if (!yellow) begin
        m4_state.tc = over_c ? cap_c - length_fixed : bucket_t'(room_c);
      end
    end
  end

  assign m4_config = after_config(m4_op_q.kind, m4_q.cfg, table_config);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < History; i++) begin
        done_valid_q[i] <= 1'b0;
      end
    end else begin
      done_valid_q[0] <= m4_op_q.valid;
      for (int i = 1; i < History; i++) begin
        done_valid_q[i] <= done_valid_q[i-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    done_q[0] <= '{meter: m4_op_q.meter, cfg: m4_config, state: m4_state};
    for (int i = 1; i < History; i++) begin
      done_q[i] <= done_q[i-1];
    end
  end

  // ANSWERS
  logic         rsp_valid_q;
  meter_rsp_t   rsp_q;
  logic         table_done_q;
  table_entry_t table_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q  <= 1'b0;
      table_done_q <= 1'b0;
    end else begin
      rsp_valid_q  <= m4_op_q.valid && m4_op_q.kind == OpArrival;
      table_done_q <= m4_op_q.valid && m4_op_q.kind inside {OpRead, OpWrite};
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_q.color <= red ? ColorRed : (yellow ? ColorYellow : ColorGreen);
    rsp_q.police <= red && m4_q.cfg.police;
    table_read_q <= '{
        cir: m4_config.cir,
        pir: m4_config.pir,
        cbs: m4_config.cbs,
        pbs: m4_config.pbs,
        aware: m4_config.aware,
        police: m4_config.police,
        default: '0
    };
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  assign table_rsp_valid_o = table_done_q || table_refuse_q || table_checked_q;
  always_comb begin
    table_rsp_o = '0;
    if (table_refuse_q) begin
      table_rsp_o.status = TableBadValue;
    end else if (table_checked_q) begin
      table_rsp_o.status = TableOk;
    end else begin
      table_rsp_o.status = TableOk;
      table_rsp_o.data   = TableDataWidth'(table_read_q);
    end
  end

  // METER RAM
  // Operations write the state alone, and a table write adds the configuration.
  logic   ram_we;
  addr_t  ram_waddr;
  entry_t ram_wdata;
  entry_t ram_wmask;

  assign ram_we = init_valid || m4_op_q.valid;
  assign ram_waddr = init_valid ? init_addr : m4_op_q.meter;
  assign ram_wdata = init_valid ? EntryReset : '{cfg: m4_config, state: m4_state};
  assign ram_wmask = (init_valid || m4_op_q.kind == OpWrite) ? '1 : entry_t'({StateWidth{1'b1}});

  tu_ram_1r1w #(
      .Depth(NumMeters),
      .Width(EntryWidth)
  ) u_meter_ram (
      .clk_i  (clk_i),
      .re_i   (issue.valid),
      .raddr_i(issue.meter),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .wmask_i(ram_wmask)
  );

  logic unused;
  assign unused = ^{req_i.meter, table_q.index, table_q.clear, table_q.table_id,
                    control_i.batch_hold, control_i.overhead, control_i.enqueue_enable,
                    control_i.dequeue_enable, table_entry.reserved1, table_entry.reserved2,
                    table_entry.reserved3, m4_q.ram_state.stamp, m4_base.stamp};

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET // assertions sample the asynchronous reset as a disable condition
  arrival_in_phase0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> phase0);

  arrival_after_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> init_done);

  no_operation_during_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_valid |-> !m4_op_q.valid);

  answer_after_arrival :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> ##5 rsp_valid_o);

  table_request_one_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_req_valid_i && table_req_i.table_id == TableMeter |->
      check_state_q == CheckIdle && !table_done_q && !table_refuse_q && !table_checked_q);

  one_table_operation_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_issue |-> ##1 !table_issue [* 5]);

  buckets_within_bursts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m4_op_q.valid |-> m4_state.tc <= cap_c && m4_state.tp <= cap_p);

  // COVER POINTS
  c_consecutive_arrivals :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      m2_op_q.valid && m2_op_q.kind == OpArrival && m4_op_q.valid &&
      m4_op_q.kind == OpArrival && m2_op_q.meter == m4_op_q.meter);

  c_police :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o && rsp_o.police);

  c_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) table_refuse_q);
`endif

endmodule

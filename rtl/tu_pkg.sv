// Shared sizes, field widths and the structs exchanged between the units.
package tu_pkg;

  // The specification names the field queue, and Verilator renames it in its C++ output.
  /* verilator lint_off SYMRSVDWORD */

  // CONFIGURATION
  // Field widths below are the product maxima. A reduced configuration uses fewer
  // entries of the same fields, so every struct keeps one layout in every build.
  typedef struct packed {
    int unsigned NumQueues;
    int unsigned NumClasses;
    int unsigned NumSubscribers;
    int unsigned NumGroups;
    int unsigned NumPorts;
    int unsigned NumDescriptors;
    int unsigned NumMeters;
    int unsigned MaxPacketBytes;
    int unsigned InFifoDepth;
    int unsigned NumThresholdProfiles;
    int unsigned NumWredProfiles;
    int unsigned BatchEntries;
    int unsigned ShaperWheelSlots;  // per wheel, a power of two of at least 128
    int unsigned ShaperShortEntries;  // short-wait list entries per level
    int unsigned ShaperEventDepth;  // event FIFO entries per level, at least 16
  } tu_cfg_t;

  // Each build selects one configuration and uses a subset of the widths, so the
  // rest are unused in it.
  /* verilator lint_off UNUSEDPARAM */
  localparam tu_cfg_t TuProductCfg = '{
      NumQueues: 32768,
      NumClasses: 8,
      NumSubscribers: 4096,
      NumGroups: 512,
      NumPorts: 16,
      NumDescriptors: 65536,
      NumMeters: 4096,
      MaxPacketBytes: 9216,
      InFifoDepth: 4,
      NumThresholdProfiles: 16,
      NumWredProfiles: 16,
      BatchEntries: 8,
      ShaperWheelSlots: 4096,
      ShaperShortEntries: 32,
      ShaperEventDepth: 32
  };

  // queue-manager proof size
  localparam tu_cfg_t TuFormalCfg = '{
      NumQueues: 4,
      NumClasses: 4,
      NumSubscribers: 1,
      NumGroups: 1,
      NumPorts: 1,
      NumDescriptors: 16,
      NumMeters: 4,
      MaxPacketBytes: 9216,
      InFifoDepth: 2,
      NumThresholdProfiles: 16,
      NumWredProfiles: 16,
      BatchEntries: 8,
      ShaperWheelSlots: 128,
      ShaperShortEntries: 32,
      ShaperEventDepth: 32
  };

  // layout size
  // Subscribers, descriptors and meters stay at the smallest counts whose RAMs still
  // go on macros, because a smaller RAM falls back to flops and adds cells. Sixteen
  // ports are the fewest that the node scheduler's pause lists accept. Four classes
  // and two profiles of each kind bring the class scheduler and admission runs under
  // the size that routes in an hour. The shaper wheel takes its smallest slot count,
  // and the short-wait list and event FIFO are cut to 8 and 16 entries.
  localparam tu_cfg_t TuLayoutCfg = '{
      NumQueues: 256,
      NumClasses: 4,
      NumSubscribers: 32,
      NumGroups: 2,
      NumPorts: 16,
      NumDescriptors: 512,
      NumMeters: 32,
      MaxPacketBytes: 9216,
      InFifoDepth: 4,
      NumThresholdProfiles: 2,
      NumWredProfiles: 2,
      BatchEntries: 8,
      ShaperWheelSlots: 128,
      ShaperShortEntries: 8,
      ShaperEventDepth: 16
  };


  // FIELD WIDTHS
  localparam int unsigned HandleWidth = 32;
  localparam int unsigned LengthWidth = 14;  // 1 to 9,216 B
  localparam int unsigned WireLengthWidth = 16;  // length field on the ports
  localparam int unsigned WireQueueWidth = 16;  // queue field on the ports
  localparam int unsigned ClassWidth = 3;
  localparam int unsigned SubscriberWidth = 12;
  localparam int unsigned QueueWidth = SubscriberWidth + ClassWidth;
  localparam int unsigned GroupWidth = 9;
  localparam int unsigned PortWidth = 4;
  localparam int unsigned PointerWidth = 16;
  localparam int unsigned CountWidth = PointerWidth + 1;
  localparam int unsigned MeterWidth = 12;
  localparam int unsigned ClassSlots = 1 << ClassWidth;
  localparam int unsigned MaxPorts = 1 << PortWidth;
  localparam int unsigned ClassQuantumWidth = 17;  // 64 B to 64 KB
  localparam int unsigned ClassRecipWidth = 26;  // ceil(2^31 / quantum)
  localparam int unsigned ClassRecipShift = 31;
  localparam int unsigned NodeQuantumWidth = 20;
  localparam int unsigned OverheadWidth = 8;  // signed bytes
  localparam int unsigned CreditWidth = 20;  // per-port byte credit
  localparam int unsigned CreditReturnWidth = 16;
  localparam int unsigned TableIdWidth = 4;
  localparam int unsigned TableIndexWidth = 20;
  localparam int unsigned TickWidth = 16;  // cycles per shaper and meter tick
  localparam int unsigned TableDataWidth = 128;
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  /* verilator lint_on UNUSEDPARAM */

  typedef logic [HandleWidth-1:0] handle_t;
  typedef logic [LengthWidth-1:0] length_t;
  typedef logic [ClassWidth-1:0] class_t;
  typedef logic [SubscriberWidth-1:0] subscriber_t;
  typedef logic [QueueWidth-1:0] queue_t;
  typedef logic [GroupWidth-1:0] group_t;
  typedef logic [PortWidth-1:0] port_t;
  typedef logic [PointerWidth-1:0] pointer_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [MeterWidth-1:0] meter_t;
  typedef logic [ClassSlots-1:0] class_mask_t;
  typedef logic signed [OverheadWidth-1:0] overhead_t;

  // ENUMERATIONS
  typedef enum logic [1:0] {
    ColorGreen  = 2'd0,
    ColorYellow = 2'd1,
    ColorRed    = 2'd2
  } color_e;

  // Listed in the order admission tests them.
  typedef enum logic [3:0] {
    DropNone         = 4'd0,
    DropBadFormat    = 4'd1,
    DropQueueOff     = 4'd2,
    DropPoliced      = 4'd3,
    DropNoDescriptor = 4'd4,
    DropBufferFull   = 4'd5,
    DropPortLimit    = 4'd6,
    DropQueueLimit   = 4'd7,
    DropDynamicLimit = 4'd8,
    DropWred         = 4'd9
  } drop_reason_e;

  typedef enum logic [1:0] {
    TierStrict    = 2'd0,
    TierCommitted = 2'd1,
    TierExcess    = 2'd2
  } tier_e;

  // Outcome of the class level at S4.
  //   DecSend   a packet of one class is sent
  //   DecSkip   no class covers its head yet; k DRR rounds are applied at once
  //   DecRotate the node level rotates a head whose deficit is not positive
  //   DecIdle   the tier holds no work that is not paused
  typedef enum logic [1:0] {
    DecSend   = 2'd0,
    DecSkip   = 2'd1,
    DecRotate = 2'd2,
    DecIdle   = 2'd3
  } decision_e;

  typedef enum logic [1:0] {
    LevelSubscriber = 2'd0,
    LevelGroup      = 2'd1,
    LevelPort       = 2'd2
  } level_e;

  // ENQUEUE PORT
  // One AXI4-Stream beat, laid out as on s_axis_tdata.
  typedef struct packed {
    logic [61:0]                reserved;
    logic [1:0]                 precedence;
    logic [WireQueueWidth-1:0]  queue;
    logic [WireLengthWidth-1:0] length;
    handle_t                    handle;
  } axis_desc_t;

  // ENQUEUE PIPELINE
  // Queue profile, one per queue.
  typedef struct packed {
    logic       enable;
    logic       meter_enable;
    meter_t     meter;
    logic [3:0] wred_profile;
    logic [3:0] threshold_profile;
  } queue_profile_t;

  // Record carried from intake through admission. Length and queue keep their wire
  // width so that a discard returns them as received.
  typedef struct packed {
    handle_t                    handle;
    logic [WireLengthWidth-1:0] length;
    logic [WireQueueWidth-1:0]  queue;
    color_e                     color;
    group_t                     group;
    port_t                      port;
    queue_profile_t             profile;
    drop_reason_e               reason;
  } enq_record_t;

  // Meter bank request and response.
  typedef struct packed {
    meter_t  meter;
    length_t length;
    color_e  color;
  } meter_req_t;

  typedef struct packed {
    color_e color;
    logic   police;  // red packet of a meter in police mode
  } meter_rsp_t;

  // Queue manager enqueue. The port is the one that admitted the packet, which its
  // release charges back even if the group has moved since.
  typedef struct packed {
    handle_t handle;
    length_t length;
    queue_t  queue;
    color_e  color;
    port_t   port;
  } qm_enq_t;

  // A queue became non-empty.
  typedef struct packed {queue_t queue;} activation_t;

  // Descriptor released back to admission at apply.
  typedef struct packed {
    queue_t  queue;
    port_t   port;
    length_t length;
  } release_t;

  // Drop sent to the buffer reader.
  typedef struct packed {
    handle_t                    handle;
    logic [WireLengthWidth-1:0] length;
    logic [WireQueueWidth-1:0]  queue;
    color_e                     color;
    port_t                      port;
    drop_reason_e               reason;
  } discard_t;

  // QUEUE ROWS
  typedef struct packed {
    pointer_t head;
    length_t  head_length;
    pointer_t tail;
    count_t   count;
  } queue_entry_t;

  typedef queue_entry_t [ClassSlots-1:0] queue_row_t;

  typedef struct packed {
    pointer_t next;
    length_t  next_length;
  } link_t;

  typedef struct packed {
    handle_t handle;
    length_t length;
    color_e  color;
    port_t   port;  // admitting port
  } descriptor_t;

  // DECISION PIPELINE
  // S3 request to the class scheduler and the queue manager.
  typedef struct packed {
    subscriber_t subscriber;
    group_t      group;
    port_t       port;
    tier_e       tier;
    logic        node_strict;  // subscriber configured strict
    logic        rotate;       // node head not positive: rotate, send nothing
  } class_req_t;

  // S4 result of the class scheduler.
  typedef struct packed {
    decision_e   kind;
    class_t      class_id;
    pointer_t    pointer;         // head sent
    length_t     length;
    link_t       link;            // speculative link[head]
    logic        link_valid;      // head had a successor when the link was read
    logic        strict;          // class sent is strict
    logic        tier_drained;    // no sendable work left in the tier after this decision
    logic        tier_paused;     // work left in the tier is all paused
    class_mask_t paused_classes;  // classes of the tier skipped for pause
  } class_rsp_t;

  // S6 record broadcast to every unit.
  typedef struct packed {
    decision_e   kind;
    tier_e       tier;
    subscriber_t subscriber;
    class_t      class_id;
    group_t      group;
    port_t       port;
    pointer_t    pointer;
    length_t     length;
    link_t       link;
    logic        link_valid;
    logic        strict;
  } commit_t;

  // Queue manager answer to an apply: work left in the subscriber after it.
  typedef struct packed {
    subscriber_t subscriber;
    class_mask_t backlog;
  } apply_rsp_t;

  // Descriptor leaving on the dequeue bus.
  typedef struct packed {
    port_t   port;
    handle_t handle;
    length_t length;
    queue_t  queue;
    color_e  color;
  } dequeue_t;

  typedef struct packed {
    port_t                      port;
    handle_t                    handle;
    logic [WireLengthWidth-1:0] length;
    logic [WireQueueWidth-1:0]  queue;
    color_e                     color;
    logic                       discard;
    drop_reason_e               reason;
  } out_desc_t;

  // PORT CREDIT
  typedef struct packed {
    port_t   port;
    length_t length;
  } credit_check_t;

  // Port squashed for credit: hold it until credit covers the length, the class
  // is paused, or strict work arrives.
  typedef struct packed {
    port_t   port;
    length_t length;
    class_t  class_id;
  } credit_hold_t;

  // SHAPER ENGINE
  // PIR check at S5, charge at apply.
  typedef struct packed {
    subscriber_t subscriber;
    group_t      group;
    port_t       port;
    length_t     length;
  } shaper_check_t;

  typedef struct packed {
    logic subscriber_ok;
    logic group_ok;
    logic port_ok;
  } shaper_ok_t;

  // PIR bucket seen by the picks at S2 and S3, in whole bytes, clipped to 0 .. 2^16 - 1,
  // and 1 for a positive bucket below one byte.
  localparam int unsigned BoundWidth = 16;

  typedef logic [BoundWidth-1:0] bound_t;

  // Result of a decision's own charge, registered from the commit and used by its apply.
  typedef struct packed {
    logic   subscriber_pir_spent;
    logic   subscriber_cir_spent;
    bound_t subscriber_bound;
    logic   group_pir_spent;
    logic   group_cir_spent;
    bound_t group_bound;
  } shaper_spend_t;

  // Outcome of one decision slot, reported at its apply for measurement.
  typedef enum logic [2:0] {
    SlotIdle        = 3'd0,  // no decision started in the slot
    SlotSent        = 3'd1,
    SlotEmpty       = 3'd2,  // class decision with nothing to send (skip, rotate, idle)
    SlotSquashPir   = 3'd3,
    SlotSquashOther = 3'd4,  // credit, table hold or full event queue
    SlotKilled      = 3'd5,  // younger decision killed behind a squash
    SlotStale       = 3'd6   // slot spent popping a stale head
  } slot_outcome_e;

  // The shaper raises only the returns. Spends reach the node scheduler by the spend
  // result of the decision.
  typedef enum logic [1:0] {
    ShaperPirSpent  = 2'd0,
    ShaperCirSpent  = 2'd1,
    ShaperPirReturn = 2'd2,  // back into the lists
    ShaperCirReturn = 2'd3   // move from excess to committed
  } shaper_event_e;

  typedef struct packed {
    shaper_event_e kind;
    level_e        level;
    subscriber_t   node;   // group or port numbers use the low bits
    bound_t        bound;  // PIR bucket after the return
  } shaper_event_t;

  // Per-port state summarised for S1.
  typedef struct packed {
    logic [MaxPorts-1:0] pir_ok;
    logic [MaxPorts-1:0] cir_ok;
  } shaper_port_t;

  // Shaper rates are M x 2^(E - 24) bytes per tick, bursts are in bytes. Buckets refill
  // once per step of 8 cycles, by Ms x 2^Es in 2^-32 B, converted at the write. Builds
  // without the shaper leave some of these unused.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned ShaperMantissaWidth = 12;
  localparam int unsigned ShaperExponentWidth = 5;
  localparam int unsigned ShaperRateShift = 8;  // rate in 2^-32 B per tick is M << (E + 8)
  localparam int unsigned ShaperBurstWidth = 21;  // 1,500 B to 1 MB
  localparam int unsigned ShaperBucketBytesWidth = 22;  // signed whole bytes
  localparam int unsigned ShaperStepCycles = 8;
  localparam int unsigned ShaperTimeWidth = 20;  // timestamp in steps
  localparam int unsigned ShaperStepMantissaWidth = 16;
  localparam int unsigned ShaperStepExponentWidth = 5;
  localparam int unsigned ShaperStepRecipWidth = 17;  // floor(2^31 / step mantissa)
  localparam int unsigned ShaperScaleWidth = 25;  // floor(2^27 / TICK)
  /* verilator lint_on UNUSEDPARAM */

  typedef struct packed {
    logic [ShaperExponentWidth-1:0] exponent;
    logic [ShaperMantissaWidth-1:0] mantissa;
  } shaper_rate_t;

  // Refill per step. A zero mantissa marks an open bucket.
  typedef struct packed {
    logic [ShaperStepExponentWidth-1:0] exponent;
    logic [ShaperStepMantissaWidth-1:0] mantissa;
  } shaper_step_t;

  // Table 11 entry. Buckets and flags are read only.
  typedef struct packed {
    logic [5:0]                               reserved;
    logic                                     excess;
    logic                                     pir_wait;
    logic signed [ShaperBucketBytesWidth-1:0] pir_bucket;
    logic signed [ShaperBucketBytesWidth-1:0] cir_bucket;
    logic [ShaperBurstWidth-1:0]              pbs;
    logic [ShaperBurstWidth-1:0]              cbs;
    shaper_rate_t                             pir;
    shaper_rate_t                             cir;
  } shaper_entry_t;

  // Configuration held per shaper, with the step rates and reciprocals computed at the
  // write.
  typedef struct packed {
    shaper_rate_t                     cir;
    shaper_rate_t                     pir;
    logic [ShaperBurstWidth-1:0]      cbs;
    logic [ShaperBurstWidth-1:0]      pbs;
    shaper_step_t                     cir_step;
    shaper_step_t                     pir_step;
    logic [ShaperStepRecipWidth-1:0]  cir_recip;
    logic [ShaperStepRecipWidth-1:0]  pir_recip;
  } shaper_config_t;

  // STATISTICS
  typedef enum logic [1:0] {
    StatEnqueue = 2'd0,
    StatDequeue = 2'd1,
    StatDrop    = 2'd2
  } stat_kind_e;

  // A drop with a bad queue number counts in the reason counters only.
  typedef struct packed {
    stat_kind_e                 kind;
    logic                       queue_valid;
    queue_t                     queue;
    logic [WireLengthWidth-1:0] length;
    drop_reason_e               reason;
  } stat_event_t;

  // CONFIGURATION
  typedef enum logic [TableIdWidth-1:0] {
    TableQueueProfile   = 4'd0,
    TableClass          = 4'd1,
    TableSubscriberNode = 4'd2,
    TableGroupNode      = 4'd3,
    TableSubscriberMap  = 4'd4,
    TableGroupMap       = 4'd5,
    TablePort           = 4'd6,
    TableMeter          = 4'd8,
    TableThreshold      = 4'd9,
    TableWred           = 4'd10,
    TableShaper         = 4'd11,
    TableQueueCounter   = 4'd12,
    TableDropCounter    = 4'd13,
    TableShadow         = 4'd14
  } table_e;

  typedef enum logic [1:0] {
    TableOk    = 2'd0,
    TableBadIndex = 2'd1,
    TableBusy  = 2'd2,  // refused while the entry is in use, for example a backlogged node
    TableBadValue = 2'd3
  } table_status_e;

  typedef struct packed {
    table_e                     table_id;
    logic [TableIndexWidth-1:0] index;
    logic                       write;
    logic                       clear;  // counter read that clears the entry
    logic                       check;  // write answered without being applied
    logic [TableDataWidth-1:0]  data;
  } table_req_t;

  typedef struct packed {
    table_status_e             status;
    logic [TableDataWidth-1:0] data;
  } table_rsp_t;

  // Table entry layouts, in data word 0 upward.
  typedef struct packed {
    logic [ClassRecipWidth-1:0]   recip;     // written by the configuration unit
    logic [5:0]                   reserved;
    logic                         strict;
    logic [ClassQuantumWidth-1:0] quantum;
  } class_entry_t;

  typedef struct packed {
    logic                        strict;
    logic [NodeQuantumWidth-1:0] quantum;
  } node_entry_t;

  typedef struct packed {
    logic        enable;
    class_mask_t pause_enable;
  } port_entry_t;

  // Global registers seen by the units.
  typedef struct packed {
    logic [TickWidth-1:0] tick;        // cycles per tick
    logic                 batch_hold;  // intake and S1 held while a shadow batch applies
    overhead_t            overhead;
    logic                 enqueue_enable;
    logic                 dequeue_enable;
  } control_t;

  // FUNCTIONS
  function automatic queue_t queue_of(subscriber_t subscriber, class_t class_id);
    return {subscriber, class_id};
  endfunction

  // Field selects of the queue number leave the other bits unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic subscriber_t subscriber_of(queue_t queue);
    return queue[QueueWidth-1:ClassWidth];
  endfunction

  function automatic class_t class_of(queue_t queue);
    return queue[ClassWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int unsigned width_of(int unsigned entries);
    return (entries > 1) ? $clog2(entries) : 1;
  endfunction

  /* verilator lint_on SYMRSVDWORD */

endpackage

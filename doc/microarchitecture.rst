Microarchitecture
=================

Turin-TM runs on one clock. Time is divided into slots of two cycles, and the
top drives one slot phase bit (``phase_i``) to every unit. Phase 0 is the first
cycle of a slot and phase 1 the second. Every pipeline stage below is one slot
long and advances on the clock edge that ends phase 1. A unit-to-unit valid is a
single-cycle pulse, sent at most once per slot, in the phase named here.

All struct types come from ``tu_pkg`` and reach the units as type parameters.
Field widths are the product maxima, and a reduced configuration uses fewer
entries of the same fields.

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Holds
   * - ``tu_cfg``
     - APB4 slave, registers, indirect table window, class reciprocal divider,
       shadow batch
   * - ``tu_meter``
     - meter RAM, timestamp, refresh sweep, meter table
   * - ``tu_admit``
     - AXI intake FIFO, queue profiles, tree-map lookup, meter request, drop
       reasons, with byte and descriptor accounting, thresholds, WRED and their
       tables in ``tu_admit_check``
   * - ``tu_qm``
     - descriptor, link, free-pointer and queue-row RAMs, row copies of the
       decisions in flight, hazards
   * - ``tu_class_sched``
     - class configuration and state per subscriber, the S4 class choice
   * - ``tu_node_sched``
     - S1 to S3, S5 commit, S6 apply, node lists and node DRR, with the S2
       and S3 choice in ``tu_node_choose``, the list engine of a level in
       ``tu_node_list`` and its flag RAMs in ``tu_node_flags``, the pause
       lists in ``tu_node_pause``, and the insertion channel, table commands
       and tree map in ``tu_node_insert``
   * - ``tu_port``
     - byte credits, credit hold, registered pause, the output bus
   * - ``tu_shaper``
     - CIR and PIR buckets per level in ``tu_shaper_level``, the S5 check in
       ``tu_shaper_check``, event queues in
       ``tu_shaper_events``, timer wheels in ``tu_shaper_arm`` and
       ``tu_shaper_wheel``, rate reciprocals in ``tu_shaper_recip``
   * - ``tu_stats``
     - queue counter RAMs, drop-reason counters, counter table commands
   * - ``tu_ram_1rw``, ``tu_ram_1r1w``, ``tu_fifo``, ``tu_rst_sync``,
       ``tu_init_sweep``, ``tu_tick``
     - shared cells

Initialization
--------------

After the synchronized reset each unit with state RAMs sweeps them to zero,
one entry per cycle, and then raises ``init_done_o``. The top ANDs these into
``init_done``. Intake stays closed and table commands wait until it is high.
Units without RAMs raise ``init_done_o`` in the first cycle out of reset.

The sweep is the shared cell ``tu_init_sweep``. Its ``valid_o`` is high for
exactly one cycle per entry, and its address stops at the last entry when the
sweep ends, so a unit that leaves the address on a RAM port after the sweep
still presents an address in range. The queue manager, the class scheduler,
the admission with its check and the meter bank use it. In the admission and
the meter bank ``valid_o`` is the write enable of the sweep and selects its
address, so no RAM port takes the address once the sweep has ended.

Enqueue path
------------

.. list-table::
   :header-rows: 1

   * - Slot
     - Unit
     - Work
   * - E1 intake
     - admit
     - pop one beat from the intake FIFO (not while ``batch_hold`` is high),
       check length and queue, read the queue profile, step the LFSR, send
       ``map_req`` to the node scheduler
   * - E2 meter
     - admit, meter
     - ``map_port_i`` returns, ``meter_req`` is sent in phase 0 and the meter
       reads its entry, the threshold and WRED entries of the descriptor are
       copied into the stage register
   * - E3 refill
     - admit, meter
     - meter refill products, WRED random thresholds for the three colors,
       occupancy RAM reads in phase 1
   * - E4 admission
     - admit, meter
     - meter color and charge in phase 0, ``meter_rsp_i`` in phase 1, counts,
       thresholds and the average in phase 0, the first drop reason and the
       occupancy writes in phase 1
   * - E5 queue manager
     - qm
     - ``enq_valid_i`` in phase 0, free pointer, descriptor and link writes,
       row read-modify-write, ``activation_valid_o``
   * - E6 statistics
     - admit
     - ``stat_valid_o``, and ``discard_valid_o`` for a drop

``map_req_valid_o`` is a phase 0 pulse and ``map_group_i`` and ``map_port_i``
are valid from the following phase 0 until the next request.

An activation is raised only after the row write that made the queue
non-empty, so an S3 read that follows it always sees the packet.

Meter bank
  The timestamp is the shared cell ``tu_tick``, a counter of ``TICK`` cycles
  (at least one) and a 20-bit tick count that wraps.
  ``tu_meter`` runs one operation per cycle through five cycles (M0 to M4):
  arrivals in phase 0 and the refresh sweep or a table command in phase 1.
  M0 reads the entry. M1 takes the configuration and the stamp of the latest
  operation on the same meter still in flight, or else the RAM's, and forms
  the elapsed ticks. M2 forms the four partial products of elapsed × CIR and
  elapsed × PIR, and M3 adds them into the two refills. M4 takes the bucket
  contents of the latest of the four operations before it on the same meter,
  or else the RAM's, refills, caps, colors and charges in one cycle, and
  writes the state back. An arrival's answer is registered at the end of M4,
  in phase 0 of E4. A table command first spends two cycles on the rate and
  burst checks, which scale with ``TICK``. A write is then a refresh that
  writes the new configuration with the state, and its answer follows the RAM
  write.

Occupancy
  Each queue's bytes are kept as two running totals modulo 2^30, bytes
  admitted (with the average, in the arrival RAM) and bytes released (in the
  release RAM), and Q is their difference. Arrivals write only the first and
  releases only the second, so a release can never be overwritten by an
  arrival. The port and buffer bytes and the descriptors in use are flops.

.. list-table::
   :header-rows: 1

   * - RAM
     - Size
     - Phase 0
     - Phase 1
   * - queue profile (1R1W)
     - queues × 24
     - intake read
     - table read or write
   * - arrival totals and average (1R1W)
     - queues × 60
     - 
     - E3 read, E4 write
   * - release totals (1R1W)
     - queues × 30
     - release read
     - E3 read, release write
   * - meters (1R1W, write mask)
     - meters × 210
     - arrival read and write
     - refresh or table read and write

Forwarding
  An arrival reads its queue in phase 1 of E3, the cycle in which the arrival
  one slot ahead writes it, so the last arrival write is kept in a register
  and replaces the RAM data for the same queue in E4. The release that
  writes in the same cycle is forwarded the same way. A release is taken in
  phase 1, read in the next phase 0 and written in the phase 1 after, so two
  releases of one queue in consecutive slots close their loop without help.
  Releases reach the port, buffer and descriptor counts in the same cycle as
  the release RAM write, which gives every count the same visibility rule.
  In the meter, M1 forwards stamps and configuration from M2 to M4 and the
  last write, and M4 forwards bucket contents from the last four results.

Loop through E4
  The decision for one descriptor feeds the next one's counts one slot later.
  Phase 0 forms Q + L, Q − A, and per color max − A and min + X − A (X being
  ⌊r × span / 65,536⌋ from E3), so phase 1 needs one shift and one compare
  for each test before the reason is chosen and the writes are formed.

Decision pipeline
-----------------

.. list-table::
   :header-rows: 1

   * - Slot
     - Unit
     - Work
   * - S1 port
     - node
     - pick a port with work, ``port_ready_i`` and a positive PIR
   * - S2 group
     - node
     - head (or second entry) of that port's list for the tier
   * - S3 subscriber
     - node
     - head (or second entry) of the group's list, ``s3_valid_o`` in phase 1
   * - S4 class
     - class, qm
     - ``row_o`` and class state are ready in phase 0, the class is chosen and
       ``link_req_valid_o`` goes out in phase 0, ``link_o`` returns in phase 1,
       ``s4_valid_o`` and ``s4_rsp_o`` are held through both cycles of S5
   * - S5 commit
     - node, port
     - ``credit_check_o`` in phase 0 against ``credit_ok_i`` (combinational),
       shaper check, commit or squash in phase 1
   * - S6 apply
     - every unit
     - ``commit_valid_o`` in phase 0, ``apply_rsp_valid_o`` of the queue
       manager within the slot

S3 request
  ``s3_valid_o`` and ``s3_req_o`` go to the class scheduler and the queue
  manager in phase 1 of S3. Both start their RAM reads then. The queue manager
  presents ``row_o`` from phase 0 of S4 until the next request.

Row coherence
  ``row_o`` includes every row write of every enqueue and of every apply whose
  ``commit_valid_i`` came before the S4 slot began. It does not include the two
  decisions still in S5 and S6. The class scheduler overlays those from its own
  record of them when they are for the same subscriber. Per class, the
  effective count is the row count less the pops in flight, and the effective
  head is the row head when nothing is in flight, or else the link of the last
  pop in flight. A class whose last pop in flight had ``link_valid`` low is not
  eligible in this decision even when its count is positive, because its new
  head is not known yet.

Link read
  ``link_req_valid_o`` in phase 0 of S4, ``link_o`` valid in phase 1. The link
  RAM is written by enqueues in phase 1 only. ``link_valid`` in the class
  response is high when the effective count before the pop was at least two.

Kills and squashes
  ``s4_kill_o`` in phase 1 of a slot kills the decision in S4 (the class
  scheduler then records no state for it). ``s5_squash_o`` in phase 1 marks
  the decision in S5 as squashed. A squash at S5 kills every younger decision
  that passes through the node that failed, so a younger decision of the same
  subscriber never outlives a squashed older one.

Commit record
  ``commit_valid_o`` is a phase 0 pulse in S6 and carries ``commit_t`` for
  every decision that passed S5, empty ones included (``DecSkip``,
  ``DecRotate`` and ``DecIdle``). Each unit applies its own part.

  - The queue manager pops ``pointer`` of ``DecSend``, writes the row, pushes the pointer on the free list, sends
    ``dequeue_valid_o`` and ``release_valid_o``, and answers every record with
    ``apply_rsp_valid_o`` and the subscriber's class backlog after the apply.
    When an enqueue appended behind ``pointer`` after the S4 link read, the
    queue manager uses the appended pointer and length as the new head.
  - The class scheduler writes the subscriber's class state as it was decided
    at S4.
  - The node scheduler charges node deficits, rotates or removes list entries
    and parks subscribers, using the backlog from ``apply_rsp_i``.

Descriptor read
  The queue manager reads the descriptor of a ``DecSend`` in phase 0 of S5,
  from ``s4_rsp_o`` of the class scheduler, which is held through S5. The read
  mux of the descriptor RAM is registered, so the descriptor is ready in phase
  1 of S6 for ``dequeue_valid_o``. A read for a decision that is then squashed
  is not used. This is the RAM's only read, once per slot.

Credit
  The port unit compares ``credit_check_o.length`` with the port's credit in
  the same cycle. ``credit_charge_valid_o`` in phase 1 of S5 deducts the length
  at commit, so the next check already sees it. ``credit_hold_valid_o`` with
  the same timing holds a port that was squashed for credit. Credit is counted
  in descriptor length only, and the overhead adjustment is never part of it.

Strict arrival
  ``strict_arrival_o`` pulses in phase 1 for the port of a subscriber that
  gains unpaused strict work, in the cycle after its subscriber-level
  insertion, and ends a credit hold of that port. The pulse comes from a flop.
  S1 counts the group-level insertion that follows as strict work of the port
  from the same cycle. A bulk decision squashed for credit while its port has
  strict work listed or being linked raises no hold, so the strict packet
  never waits for the bulk length.

Pause
  ``tu_port`` registers ``pause_i`` once, masks it with each port's pause
  enable and drives the result to the class and node schedulers.

Node scheduler
--------------

Each group keeps strict, committed and excess lists of its subscribers, and
each port the same three lists of its groups. The 16 ports are chosen at S1
from summary bits in flops. List operations happen in two places. The apply
of a decision pops, rotates or charges the child it served, and the insertion
channel links children for activations, shaper events, pause drains and table
commands, one operation per slot. It links at the tail, except for a
subscriber that resumes its turn at the head (below).

Per child we keep a location in each list (an entry flag and a listed flag
per tier), a wheel flag, an excess flag, the node deficit and the last PIR
margin. A child is live in a list while it has an entry there, is listed for
that tier and is not on the wheel. A move between tiers leaves a stale entry
behind, which is popped when it reaches the head, and a move back to a list
where the entry still stands revives it.

State and RAM ports
  Both levels use one list engine (``tu_node_list``). Each parent's three
  lists (nonempty, second valid, head, second entry and tail) sit in one RAM
  word, and each child's entry and listed flags, excess, positive, strict and
  wheel bits and margin in another. The list RAM is read one cycle before it
  is needed, in phase 1 of the slot before the pick (S1 for the port lists, S2
  for the group lists) and of the slot before the apply. The flag RAMs are read in phase 0 of the pick slot,
  with the head and second entry taken from the list as the write of that
  phase 0 leaves it, and are used in phase 1. An insertion learns its parent
  only in its commit phase 0, so it updates the child's flags then and writes
  the link into the list in the next phase 0. A pick in the slot of the
  commit appends the new child to its own view, so S2 and S3 see a child
  inserted in phase 0 of their slot, as S1's early pick of a port with a
  strict insertion under way expects. The parent's nonempty summary
  bit is set at the commit, so S1 and S2 never see a list emptier than the
  flags say. Each reader merges the list writes that land between its read
  and its use, and assertions compare every merged view with a copy of the
  RAM contents.

  .. list-table::
     :header-rows: 1

     * - RAM (subscriber level)
       - Depth × bits
       - Copies
       - Reads per slot
       - Writes per slot
     * - Lists of a group
       - 512 × 114
       - 2
       - first copy: next S3 (phase 1) and insertion (phase 0); second
         copy: next apply (phase 1)
       - insertion link (phase 0), apply (phase 1)
     * - Flags of a subscriber
       - 4,096 × 13
       - 3
       - first copy: S3 head (phase 0) and insertion child (phase 1);
         second copy: S3 second entry (phase 0) and committed head for a
         push (phase 1); third copy: apply child (phase 0) and excess head
         for a push (phase 1)
       - insertion (phase 0), apply or delayed wheel set (phase 1)
     * - Deficit, configuration
       - 4,096 × 24, 4,096 × 29
       - 1
       - apply (phase 0), insertion (phase 1)
       - insertion (phase 0), apply (phase 1, deficit only)
     * - Next pointers, one per tier
       - 4,096 × 12
       - 1
       - apply (phase 0)
       - insertion link (phase 0), apply rotation (phase 1)
     * - Subscriber map
       - 4,096 × 9
       - 1
       - intake (phase 0), insertion (phase 1)
       - table write (phase 0)
     * - Parked tiers and pause-list membership
       - 4,096 × 3
       - 1
       - apply child (phase 0), insertion child (phase 1)
       - activation or drain (phase 0), park (phase 1)
     * - Pause classes, pause links
       - 4,096 × 8, × 12
       - 1
       - drain (phase 1)
       - activation or drain (phase 0), park (phase 1)

  The group level has the same list, flag, deficit, configuration and link
  RAMs at 16 ports and 512 groups (lists 16 × 87, flags 512 × 13). Arrays
  of up to 4,096 bits, such as the port lists, map to flops inside the RAM
  wrapper. The nonempty bits per tier of each port (read by S1) and of each
  group (read by S2 for the group it takes), the group-to-port map and the
  heads and tails of the 16 pause lists are plain flops, and all of them are
  reset. Every RAM, the wheel and membership bits included, is cleared by
  the initialization sweep.

Tiers
  A subscriber is listed committed or excess by its own CIR, set by the
  ``ShaperCirSpent`` and ``ShaperCirReturn`` events. A group records which of
  its own subscriber lists hold work, and its excess flag follows its own CIR
  events. The group serves in its port's committed list while it has
  committed subscribers and its CIR is positive, and in the excess list while
  it has excess subscribers, or committed ones with its CIR spent. A group
  taken from the excess list with its CIR spent serves its committed
  subscribers first, so the pick carries two tiers: the port list the group
  came from and the group list the subscriber comes from.

Wheel
  ``ShaperPirSpent`` sets the wheel flag, and every entry of the node goes
  stale. ``ShaperPirReturn`` clears it, and the node is linked again wherever
  it is listed and has no entry. The excess flag is untouched by both, so a
  node whose CIR is still spent comes back in the excess list. A squash for
  PIR at S5 sets the wheel flag at once, without waiting for the event.

  The squash comes in phase 1, where the apply holds the write port of the
  flag RAM. We therefore hold the set for two slots and write it, under the
  write mask, in the phase 1 of the apply slot that the squashed decision
  leaves empty. Until then every flag read (S2 and S3 heads and second
  entries, the insertion child and the apply child) ORs the held sets into
  the wheel bit. An insertion commit of the same child writes the merged
  wheel bit itself and drops the held set, so a ``ShaperPirReturn`` that
  commits inside the two slots is not undone. Assertions compare every
  merged read with a model of the flags kept as one flop per child.

Margins
  ``shaper_ok_i`` is registered at the end of phase 0 of S5, and its two
  margins travel with the decision. The apply of a ``DecSend`` stores them for
  its subscriber and group, and ``ShaperPirReturn`` stores the event's margin.
  S2 and S3 count the picks through the head that are not yet applied (S3 to
  apply for a group, S4 to apply for a subscriber). When the count is above
  the head's margin and the second entry is ready, the second entry is taken.
  A margin stored at a wheel return is usually stale by the time the node
  reaches the head, so the second entry is also taken when it has fewer picks
  in flight than the head.

  S2 also takes the second group while a subscriber pop through the head
  group is in flight (S4 to apply) and none is in flight through the second
  group. Until that pop is applied, S3 would see the same stale subscriber
  at the head and spend the slot popping it again.

Resumed turns
  A ``ShaperPirReturn``, ``ShaperCirSpent`` or ``ShaperCirReturn`` that links a
  subscriber into its committed or excess list while its deficit is positive
  asks for a push. The commit decides that from the deficit that the
  insertion reads anyway, and the deferred write in the next phase 0 makes
  it. In the phase 1 between, the list word read for the insertion gives the
  heads, and the second and third flag copies, which are idle in phase 1,
  read the flags of the committed and excess heads. The deferred write pushes
  the child when that head is live, its margin is 7 and the apply of the
  same phase 1 left it at the head. Otherwise it appends the child. Strict
  lists always append.

  A push sets the head to the child and the second entry to the old head,
  and leaves the tail. It writes the child's next pointer to the old head, on
  the link RAM port that an append uses for the old tail, because a later
  push can make the child second. A push therefore takes the insertion's own
  slot and writes, and the channel still does one operation per slot. A pick in the slot of the commit does not
  append a child that asks for a push onto a nonempty list, and sees it one
  slot later from the deferred write. An apply whose child a push has made
  second neither rotates nor pops it. The charge stands, and the child is
  rotated or popped when it reaches the head again, as after a pick of the
  second entry. A child that returns while its old entry still stands is
  revived in place.

  We push only ahead of a live head with the largest margin. A returning
  subscriber has a nearly empty bucket, so two of them as head and second
  leave S3 without a ready entry, and siblings further back wait past their
  burst caps. In the node bench (``make test-node``, ``margin_skip`` with
  margins) a push ahead of any head carried 23% of the summed PIR of 64
  PIR-limited subscribers, and the rule above carries 99.84%, against 99.98%
  with tail links only. The group engine keeps tail links (parameter
  ``ResumeAtHead`` off), because the same rule at group level carried 90.9%
  of the summed PIR of 16 PIR-limited groups against 97.6% without it.

Port tiers
  S1 takes ports with strict work first, then ports with ``cir_ok``, then
  ports with only ``pir_ok``, round robin within each set. A port with
  ``pir_ok`` low, ``port_ready_i`` low, dequeue enable low or
  ``control_i.batch_hold`` high starts no decision. Decisions already past S1
  finish.

Statistics
----------

``tu_stats`` keeps the queue counters in three RAMs of 32,768 × 128 bits
behind ``tu_ram_1r1w``, one per kind (enqueue, dequeue, drop), and the 16
drop-reason counters in flops. A row holds the packet count in bits 63:0 and
the byte count in bits 127:64. Splitting by kind gives each RAM at most one
event every two cycles, so its other cycle is free for a table command.

.. list-table::
   :header-rows: 1

   * - Source
     - Timing
     - Goes to
   * - ``stat_valid_o`` of admission
     - phase 0 of E5
     - enqueue or drop RAM by ``kind``, reason counter for a drop
   * - ``dequeue_valid_o`` of the queue manager
     - at most once per slot
     - dequeue RAM

Each RAM has its own four-stage read-modify-write pipeline. The RAM is
built with ``RegisterMux`` set, because at the product size it is tiled over
256 rows of macros and its read mux would not fit in the update cycle.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - read
     - t
     - RAM read address from the event or the table command
   * - read mux
     - t + 1
     - the macro row is selected into the RAM's output register
   * - update
     - t + 2
     - row from the RAM or forwarded, new row computed
   * - write
     - t + 3
     - RAM write from flops

The new row needs no full 64-bit add, because the increment is 1 for packets
and at most 16 bits for bytes. The low 16 bits are added while the upper 48
bits are incremented in parallel, and the carry picks the upper half. That
fits the update cycle behind the RAM read.

Forwarding
  A row read at cycle t misses the writes of the three operations ahead of
  it: the one in the write stage, and the two that wrote in cycles t and
  t + 1 (the RAM returns old data on a same-cycle write). The bank keeps the
  rows and values of its last two writes, and the update stage takes the
  youngest of the three that matches its row. Events for one queue in consecutive slots, and an
  event next to a table command on the same row, are counted this way. An
  enqueue and a dequeue of one queue in one slot go to different RAMs.

Table commands
  A command on table 12 enters the pipeline of its kind in the first cycle
  without an event, which is at most one cycle late. A read captures the row
  as updated by every older event. A read with clear also writes zero, and a
  write writes the command data. The answer follows the write stage. A
  command on table 13 is done on the flops in the same way, in a cycle
  without a drop event.

Initialization
  The sweep writes zero to one row of each RAM per cycle, 32,768 cycles in
  all, and then raises ``init_done_o``. The reason counters are reset flops.

Tables
------

``tu_cfg`` sends one table request at a time as a single-cycle
``table_req_valid`` with ``table_req_t``. The unit that owns the table answers
with exactly one single-cycle ``table_rsp_valid`` and ``table_rsp_t``, after
writing or reading the entry in a cycle where its RAM port is free, so no
decision sees half an entry. Units ignore table numbers they do not own. The
node scheduler also reads the strict bit of every class table write, without
answering it, and keeps its own copy of each subscriber's strict mask.

A request with ``check`` set is a write that is answered and not applied. The
unit that owns the table answers it with the result that a write of the same
entry would get in that slot and changes nothing.

.. list-table::
   :header-rows: 1

   * - Table
     - Check
     - Answered by
   * - class
     - quantum from 64 to 65,536
     - ``tu_class_sched``, in the cycle after the request
   * - subscriber and group node
     - quantum at least 9,216 plus ``OVERHEAD``
     - the node scheduler's insertion channel
   * - subscriber and group map
     - node not in use, as for a write
     - the node scheduler's insertion channel
   * - queue profile
     - meter number below the number of meters
     - ``tu_admit``, in its next phase 1
   * - meter
     - rates and bursts in range at the current ``TICK``
     - ``tu_meter``, after the product and compare steps of a write
   * - shaper
     - rates and bursts in range
     - ``tu_shaper``
   * - port, threshold, WRED
     - none
     - the owning unit, as for a write

The class scheduler never checks the quantum of a write, because ``tu_cfg``
refuses a single class write with a bad quantum before it sends it. The node
scheduler copies the strict bit of every class write it sees, so a bad class
write must never reach the units. The check answer of a tree-map entry can be
out of date one slot later, since a wheel return or a pause drain may list a
subscriber of the node in between.

.. list-table::
   :header-rows: 1

   * - Table
     - Owner
     - Index
     - Entry
   * - ``TableQueueProfile``
     - admit
     - queue
     - ``queue_profile_t``
   * - ``TableClass``
     - class
     - queue
     - ``class_entry_t``
   * - ``TableSubscriberNode``
     - node
     - subscriber
     - ``node_entry_t``
   * - ``TableGroupNode``
     - node
     - group
     - ``node_entry_t``
   * - ``TableSubscriberMap``
     - node
     - subscriber
     - group in bits 8 to 0
   * - ``TableGroupMap``
     - node
     - group
     - port in bits 3 to 0
   * - ``TablePort``
     - port
     - port
     - ``port_entry_t``
   * - ``TableMeter``
     - meter
     - meter
     - rates, bursts and mode, as in the interface specification
   * - ``TableThreshold``
     - admit
     - profile, 16 + port, 32
     - limits, alpha exponent and enable
   * - ``TableWred``
     - admit
     - profile × 4 + color
     - min, max, span, or the weight in color slot 3
   * - ``TableQueueCounter``
     - stats
     - kind × queues + queue
     - packets, bytes
   * - ``TableDropCounter``
     - stats
     - drop reason
     - packets, bytes
   * - ``TableShaper``
     - shaper
     - subscriber, then group, then port
     - ``shaper_entry_t``

A request with ``clear`` set is a counter read with clear. Only the shadow
batch sends requests with ``check`` set.

Shadow batch
------------

``tu_cfg_batch``, inside ``tu_cfg``, keeps up to eight staged writes (table,
index and 128 data bits) in flops. A staged class entry goes through the
divider when it is staged, so the reciprocal is stored with it and the commit
needs no divider time. A class entry with a quantum out of range skips the
divider and is stored with a reciprocal of zero, to be refused by its check. A
commit runs these steps:

1. Wait for ``init_done``.
2. Raise ``control.batch_hold``. The node scheduler starts no decision at S1
   and admission pops no beat into E1 while it is high.
3. Wait 32 cycles for the work in flight to finish.
4. Send every staged entry with ``check`` set, in staging order, each once
   the previous one has been answered. The first answer that is not
   ``TableOk`` ends the commit with result 1.
5. Send the tree-map entries as writes, then the other entries, each in
   staging order. A pass over the eight positions skips the entries of the
   other kind in one cycle each. A refused write ends the commit with result
   1 when no write has been taken yet. A later one is recorded for result 2,
   and the remaining entries are still written.
6. Drop the hold and set ``done``.

The drain bound follows from the pipelines. The units sample
``batch_hold`` at most one cycle late. A decision that entered S1 in the
slot before the hold took effect leaves S6 six slots later, and its apply
writes land in that last slot. A beat popped into E1 in that slot leaves E5
five slots later. That gives 2 + 12 = 14 cycles. The 32 cycles we wait also
cover nine slots of the node scheduler's insertion channel, so the
activations of the last enqueues are in the lists before a tree-map entry is
checked.

A check stays valid up to the write of its entry for every table but the
group map. With intake and S1 held no node gains or loses descriptors, and
``tu_cfg`` refuses writes of ``TICK`` and ``OVERHEAD`` while ``batch_busy``
is high, so the rate limits of the meter and shaper checks and the node
quantum floor cannot move. The wheel and the pause drain keep running under
the hold, and each can link a subscriber into the lists of a group that had
no list entry when its group-map entry passed its check. Writing the tree-map
entries first turns that refusal into result 1 when it hits the first
tree-map write. Holding wheel returns and pause drains in the insertion
channel during a commit would close the case, but it would also delay
returns by the length of the commit, so we left it open.

``tu_cfg_batch`` keeps counters of the checks passed, the writes taken and
the writes refused in each commit, for its assertions only. The assertions
state the commit's invariants:

- No write is sent after a refused check, or before every entry has passed
  its check.
- Tree-map writes go before the others.
- Result 0 means that every entry was taken, and result 1 that none was.
- Result 2 names a tree-map entry, and every other entry was taken.

``make formal-batch`` proves each of them at three entries with a drain of
two cycles. The harness answers every request after any delay. It gives each
entry a status of its own for its check and its write, except that a
tree-map write may get any status. It also checks that checks and writes go
out in the order above and that the status names the first refused entry
and its code. The proofs are unbounded (``abc pdr``). A cover run of 40
cycles, enough for a commit of three entries, reaches result 0 and result 2
with three entries and result 1 from a check and from a write. The harness
resets only at the start, so a reset inside a commit is left to the
``batch_reset`` cases of the configuration bench and the top level.

Shaped throughput
-----------------

A port of PIR-limited subscribers sends one or a few packets per subscriber
between wheel turns, so most decisions either spend a bucket or meet a node
that has just spent one. The node scheduler and the shaper therefore work
as one loop around the bucket, at subscriber and group level alike. The
node scheduler's part is in the section on the node scheduler and the
shaper's part in the section on the shaper engine. This section gives the
rules they share and the signals between them.

Spend at apply
  The commit (E5) of a decision registers the result of its own charge in
  ``shaper_spend_t`` at the end of phase 0 of S6, and the node scheduler's
  apply uses it in phase 1 of the same slot. A served child whose PIR bucket
  is no longer positive is popped from the list it was served from by that
  apply and its location becomes the wheel. Every other entry it has (a
  strict entry, say) is stale from then on, and the return relinks it in each
  tier that has work. A CIR spend moves the child from the committed to the
  excess list in the same apply. Neither spend uses the insertion channel,
  which carries only returns, activations, pause drains and table commands.
  An insertion from below never links a parent whose location is the wheel.

Bounds
  ``shaper_spend_t`` and every ``ShaperPirReturn`` carry the node's PIR bucket
  after that write in whole bytes, clipped to 0 .. 65,535 (``bound_t``). The
  node scheduler keeps it per child in place of the old margin. Refresh and
  wheel writes only add refill, so the stored value is a lower bound of the
  bucket until the next charge. S2 and S3 subtract the lengths of the
  decisions in flight through the node, with one minimum packet plus
  ``OVERHEAD`` for a decision whose length is not known yet (before S5), and
  pick a head only while the result is positive.

Last packet
  When a pick's bound less one minimum packet plus ``OVERHEAD`` is not
  positive, the decision will spend its node. The pick unlinks the node from
  its list at once, so the next pick sees the entry behind it. The apply then
  only puts the node on the wheel. A squash, or a decision whose charge left
  the bucket positive after all, puts the node back at the head of that list.

Stale heads
  A head that is stale (its tier moved, its work paused or emptied, its
  location the wheel) is passed over by the pick, which takes the second
  entry in the same slot. The stale head is popped without a decision slot.
  Every pop or move carries the node that its pick saw, and it is dropped
  when the list head is another node by then or the node has already left,
  so two picks that pass over the same stale head never pop a live node.

Exact check
  The S5 check counts the refill up to its own cycle and every write made
  to the node before it, refresh, wheel and table writes included, so it
  refuses only a packet longer than the pick assumed. A level whose event
  queue is too full for the events of a decision holds back new decisions
  through that level at S1 or S2 and never fails a check.

Time resolution
  Buckets refill from a time of at most 8 cycles of resolution at every
  ``TICK`` setting, so one step of refill at 100 Gb/s is 250 B, a sixth of
  the smallest burst. A node whose bucket turns positive within one wheel
  slot of its spend is pickable again within 32 cycles of that. A 1,500 B
  burst lasts 48 cycles at 100 Gb/s, so such a node never reaches its cap
  while it waits.

Resumed turns
  A node spent while its DRR turn is still open (deficit positive) returns
  to the head of its list, at subscriber and group level alike.

Slot outcome
  For measurement the node scheduler reports the outcome of every decision
  slot at its apply (``slot_outcome_e``): idle, sent, an empty class
  decision, squashed for PIR, squashed for another reason, killed behind a
  squash, or spent popping a stale head. The top keeps it on the net
  ``slot_outcome`` for the testbench to count.

With these rules the lost slots are empty class decisions and squashes for
credit. The mixed port of 3,596 subscribers at 10 Mb/s and 500 at 120 Mb/s
(1,500 B bursts, 64 B packets, 96% of the port) offers about 0.71 packets
per slot. Every one of them spends its subscriber, and every return takes
one slot of the insertion channel, so the channel carries about 0.71 events
per slot instead of the 1.43 that spends and returns needed together.

Shaper engine
-------------

``tu_shaper`` holds the tick counter, the table front end with its two
reciprocal dividers (``tu_shaper_recip``) and one ``tu_shaper_level`` per
level. A level keeps its S5 check in ``tu_shaper_check``, its event queue in
``tu_shaper_events`` and its wheel in ``tu_shaper_arm`` (the wait) and
``tu_shaper_wheel`` (the slots). The subscriber and group levels keep their state in ``tu_ram_1r1w``
(4,096 and 512 entries of 236 bits) and each has a timer wheel
(``tu_shaper_wheel``). The port level uses the same module with 16 entries,
which stay in flops, and no wheel. An entry holds both buckets in bytes with
32 fraction bits (54 bits, signed), the timestamp, the configuration with the
two reciprocals, and four flags: waiting for PIR, in excess, and a wheel
record present for PIR and for CIR.

Pipeline
  Every access to a level is an op that reads its entry in E0 and writes it
  back in E5, five cycles later. Decisions read in phase 1 and write in phase
  0, and all other ops (called service ops here) read in phase 0 and write in
  phase 1, so each RAM port is used once per cycle.

  .. list-table::
     :header-rows: 1

     * - Stage
       - Decision op
       - Work
     * - E0
       - S3 phase 1 (``s3_valid_i``)
       - RAM read, ``now`` sampled
     * - E1
       - S4 phase 0
       - entry out of the RAM, elapsed ticks, check base and check product
     * - E2
       - S4 phase 1
       - mantissa × elapsed, check refill shifted, check level less the older
         charges
     * - E3
       - S5 phase 0 (check)
       - refill shifted and saturated, ``ok_o`` and margin answered
     * - E4
       - S5 phase 1 (squash)
       - forwarding, burst and charge terms
     * - E5
       - S6 phase 0 (commit)
       - min(previous + refill, burst) − charge, flags, events, RAM write

  The E5 loop has one adder. E4 registers burst − refill, refill − charge and
  burst − charge, so E5 only compares the previous value with the first and
  adds the second.

RAM use per slot
  .. list-table::
     :header-rows: 1

     * - Port
       - Phase 0
       - Phase 1
     * - read
       - service op
       - decision (S3 prefetch)
     * - write
       - decision charge
       - service op

  Service ops are, in priority order: a table command, a refresh (one every
  64 slots, so the 4,096 subscribers are swept every 524,288 cycles), and a
  wheel record. The port level refreshes one port in every slot. Service ops
  wait while the level's event FIFO has fewer than eight free entries.

Forwarding
  An op must see every write made between its read and its own write. The
  last four writes are kept in a history, and E4 takes the youngest one to
  the same node, or else the RAM entry with its refill. A forwarded write is at
  most five cycles old, so with ``TICK`` of at least 8 it is at most one tick
  old and its refill is one tick's rate, a shift of the rate with no multiply.

  A refresh or a wheel visit is dropped (killed) when a decision reads or
  writes its node while it is in flight, because the decision's own write
  carries the same refill. A dropped wheel visit is armed again one tick
  later. With these kills a decision is never forwarded a write from the
  cycle just before its own, which keeps E4 free of a same-cycle bypass.

Check
  The check at E3 answers from flops. E1 takes the PIR bucket as read in E0,
  less the charge of the decision two ahead (which wrote in E1), with the
  burst less the same charge. The full multiply of the refill path ends only
  in E3, so the check makes its own lower bound of the refill since the
  entry's timestamp. E1 rounds the elapsed ticks down to their three leading
  bits, which gives q × 2^s with q from 0 to 7, and selects M × q from the eight
  multiples of the mantissa, which are built from the RAM output in parallel
  with the subtract. E2 shifts that product left by E + 8 + s and saturates it
  at 1 MB, adds it to the level, caps the sum at the burst and takes off the
  charge of the decision one ahead when ``s5_squash`` shows that it committed.
  The compare against the burst and the two sums run in parallel, in one bit
  more than the bucket. The shift puts six multiplexer levels ahead of the E2
  add, and that path has not been timed.

  The bound is exact up to seven ticks and at least four fifths of the exact
  refill beyond. The margins come from the same level in whole bytes without
  the refill. E3 compares the margin levels with the length of the packet.
  Each of these steps, and ignoring service writes in the window, can only
  make the answer lower than the exact bucket, so the check can refuse a
  decision but never send one on a spent bucket. An assertion compares the
  check's refill with the exact product in every cycle. A node that
  is not waiting always has a positive PIR bucket as last written, so a
  refused node is never stuck: the older charge writes the exact value, and
  the node either goes to the wheel or passes at its next pick.

Table commands
  A write is checked for range and the reciprocals floor(2^24 / M) are
  computed one bit per cycle (25 cycles). The level then holds the node. Every
  decision through it that reads the entry from then on answers its own check
  high and raises ``hold_o``, which the top turns into a low ``port_ok``, so
  the node scheduler squashes the decision without parking the node and the
  decision writes nothing. After eight cycles every older decision has
  written, and the command goes in as a service op, which settles both buckets
  at the old rate, caps them at the new bursts and writes the new
  configuration. The hold ends with that write. A read is the same op with the
  configuration unchanged.

Events
  E5 decides the tier moves of its node (at most two events, CirSpent then
  PirSpent, or CirReturn then PirReturn when both buckets come back together) and at most one wheel record to arm.
  Each op's events go into the level's 16-entry FIFO as one entry, so the
  events of a node stay in order.

  The node scheduler parks a node whose own check was low in a squashed
  decision, and the squash sets its wheel flag. That decision then writes its
  refill with no charge and puts the node in the PIR wait, with no PirSpent.
  A node that is in fact positive (the check left out the latest refill) is
  answered at once with a PirReturn, and one that is not gets a wheel record.
  When the FIFO is too full for the event, the record is placed at the current
  tick, so the node is visited as soon as the FIFO drains. The two levels
  share the event channel and take turns. A check fails while its level's FIFO
  has fewer than eight free entries, which keeps the FIFO from overflowing.

  The channel takes one event per slot, behind activations. A node that sends
  one minimum packet per wheel turn costs a PirSpent and a PirReturn per
  packet, which the mixed port of 3,596 subscribers at 10 Mb/s and 500 at
  120 Mb/s turns into 1.43 events per slot. A spend whose E5 finds four or
  more entries in the FIFO (``busy_q``, registered in E4) therefore places its
  PIR record at the return level min(PBS / 2, 128 ticks of PIR) instead of at
  zero. E4 registers that level, and E5 subtracts the new bucket from it in
  place of the negation, so the loop gains no adder. The node then sends
  about level / packet packets per turn. Only a spend raises the level, so a
  lone node, whose FIFO is empty, still sends one packet per turn, evenly
  spaced.

Wheel
  Each level has 256 slots of one tick, each a linked list of records. A
  record is a node with the bucket it waits for, so a node has at most one
  record per bucket. Heads are in flops and the next pointers in a
  ``tu_ram_1r1w`` of twice the node count. A record is pushed at the head of
  its slot list. The scanner follows the tick: when it reaches a slot it takes
  the whole list at once and walks it, one record per slot, so a push never
  races a pop on the same list. It moves to the next slot when the list is
  empty and its tick has passed.

  The wait is computed in three cycles after E5: the shortfall shifted by the
  rate exponent plus 8, times floor(2^24 / M), divided by 2^24, plus one tick. The
  estimate is never above the exact wait, so a record can come up early, in
  which case the visit arms it again for the rest. A wait of 256 ticks or
  more is placed 255 ticks ahead. A record due at or before the scanner's
  tick goes into the current slot, which the scanner then takes again.

  A node whose record is still on the wheel (a stale one after a table
  command returned it early, or a CIR record while PIR is spent) is not
  pushed again, and the existing record is examined when it comes up. To
  keep such records rare, a waiting node is returned only by a visit of its
  PIR record or by a table command. A refresh or a CIR visit that finds its
  PIR bucket positive leaves it waiting, because a node returned ahead of a
  record placed at the return level would otherwise wait for that record at
  its next spend.

RAMs
----

Every RAM is a ``tu_ram_1rw`` (one port) or a ``tu_ram_1r1w`` (one read port,
one write port with a per-bit mask). Both have a read latency of one cycle, or
two when ``RegisterMux`` is set, and a read and a write of one address in the
same cycle return the old data. With ``RegisterMux`` the read data is held
from the second cycle after a read until the next read lands. Simulation uses
behavioral arrays unless ``TU_ASAP7_MACROS`` is defined.

Arrays of up to 4,096 bits stay in flops. Larger arrays are tiled onto the
ASAP7 macros by the rule in ``tu_macro_pkg``, the only place that lists the
macro shapes:

- One-port RAMs go on the SRAM macros and one-read one-write RAMs on the
  register-file macros.
- The shape that needs the fewest macros wins, then the one with the fewest
  rows (the shallowest read mux), then the smallest area with the 2 um halo.
- A register file packs a power of two of narrow entries into one word, and a
  write touches its own entry through the mask.

The read mux is an AND-OR tree selected by a one-hot row register. Every macro
of a RAM sees the same address and write data, and a row's chip enable comes
from the row field of the address.

The arrays of the queue manager and the class scheduler at product size:

.. list-table::
   :header-rows: 1

   * - RAM
     - Depth x bits
     - Macro
     - Macros
     - Mux rows
     - Read latency
   * - Descriptor
     - 65,536 x 48
     - 2,048 x 39 SRAM
     - 64
     - 32
     - 2 (registered)
   * - Link
     - 65,536 x 30
     - 2,048 x 39 SRAM
     - 32
     - 32
     - 1
   * - Free pointers
     - 65,536 x 16
     - 2,048 x 39 SRAM
     - 32
     - 32
     - 1
   * - Queue rows
     - 4,096 x 504
     - 128 x 64 register file
     - 256
     - 32
     - 1
   * - Class state
     - 4,096 x 491
     - 128 x 64 register file
     - 256
     - 32
     - 1

Only the descriptor RAM has its mux registered. The link, queue-row and class
RAMs are read inside the S4 loop, where the class choice drives the link read
in the same slot, and the free-pointer read lands in flops of its own unit.

Timing
------

The clock is 2,500 ps. The SDC gives every data input 1,000 ps of input delay
and every output 1,000 ps of output delay, so a unit synthesized alone is timed
as if its neighbors used 40% of the cycle on each side of it.

``make synth UNIT=<module>`` runs the stock flow on one module at product size
from the same config and SDC, and ``make synth`` runs the whole top. Synthesis
leaves each macro input on one unbuffered net that reaches every tile and
buffers other wide nets as long chains, so a hook after synthesis replaces its
buffers with the flow's gain-based buffering before the netlist is timed. Recovery and removal on the asynchronous reset pins are not
timed before placement. The figures below are from this hook at the slow
corner, split by whether the path ends at a flop or at a macro pin. Cells are
counted before the buffering and the area includes the macros.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Macros
     - Slack to flops (ps)
     - Slack to macros (ps)
   * - ``tu_qm``
     - 29,809
     - 503,633
     - 128 SRAM, 256 register file
     - +801.5
     - +753.8
   * - ``tu_class_sched``
     - 51,397
     - 76,672
     - 256 register file
     - +70.2
     - +916.9
   * - ``tu_port``
     - 11,412
     - 1,453
     - none
     - +516.4
     - none
   * - ``tu_admit``
     - 8,905
     - 36,447
     - 128 register file
     - +1,068.6
     - +1,071.0

The class scheduler's worst path runs from ``row_i`` through the deficit
compare and the class pick to ``s4_length_q``. At the top, ``row_i`` comes
from the queue-row RAM and its read mux, and the same choice drives
``link_req_o`` into the link RAM's address in the same cycle. This S4 loop
crosses two units. Its segments, timed in the unit runs above, are 610 ps from
the queue-row RAM to ``row_o``, 1,347 ps from ``row_i`` to ``link_req_o``
(1,734 ps from the class RAM), and 296 ps from ``link_req_i`` to a link macro
pin, which sum to 2,253 ps against the 2,450 ps the macro allows, or +197 ps
before placement.

Layout size
-----------

``make pnr`` places and routes ``tu_tm_layout``, which is ``tu_tm`` built
with the package configuration ``TuLayoutCfg``. Its sizes are the
smallest that keep every unit and every kind of RAM that the product uses
(the 2048 × 39 SRAM, and the 128 × 64 and 64 × 64 register files, 44 macros
in all). Note that a smaller count does not always remove cells. A RAM of
4,096 bits or less stays in flops (``MaxFlopBits`` in ``tu_macro_pkg``), so
below these counts the subscriber, meter and free-pointer RAMs move from
macros into flops and the cell count grows.

.. list-table::
   :header-rows: 1

   * - Field
     - Product
     - Layout
     - Reason
   * - Subscribers (queues and statistics rows)
     - 4,096 (32,768)
     - 32 (256)
     - queue-row, class, profile, occupancy, shaper and counter RAMs still go
       on register files
   * - Classes
     - 8
     - 8
     - the class scheduler's S4 logic is built for eight classes whatever the
       count, and the S4 loop keeps its product width
   * - Groups
     - 512
     - 2
     - group lists stay in flops at any size, and at this size the group
       shapers do too. Two is the fewest that the shaper wheel accepts
   * - Ports
     - 16
     - 16
     - the node scheduler's pause lists index their per-port arrays with the
       full port number, which does not lint below 16 ports
   * - Descriptors
     - 65,536
     - 512
     - the smallest count at which the descriptor, link and free-pointer RAMs
       are all over 4,096 bits and go on SRAM macros
   * - Meters
     - 4,096
     - 32
     - one per subscriber, as at product size, and the meter RAM stays on
       register files
   * - Intake FIFO
     - 4
     - 4
     - as at product size

Synthesis of the layout top (``make synth UNIT=tu_tm_layout``) gave 109,573
cells, 12,291 of them flops, and 21 macros (4 SRAM, 17 register files) in
31,559 um2. That run had 8 groups and came before the shaper engine, the
statistics, the meter bank and the admission thresholds were added, and
before the hook replaced the synthesis buffers, so its buffering was added on
top of them. The worst setup slack was +145.0 ps to flops and +580.9 ps to
macros. The worst path to a flop starts
at ``credit_valid_i`` and ends at a credit counter of the port unit, and the
worst path between flops (+530.4 ps) is the subscriber deficit bypass of the
node scheduler. The worst path to a macro is the S4 loop, from the class state
RAM through the class pick to the link RAM's address (1,869 ps of 2,450 ps).
At product size the same loop also passes the 32-row read muxes and the
address fan-out to 32 link macros, which this size does not have.

The layout top has not been synthesized since. We read it the way ``make
elab`` does and then ran ``opt``, ``memory -nomap`` and ``stat`` in Yosys,
without technology mapping. That count gives 52,658 flop bits (56,664 with 8
groups), before synthesis removes constant and unused bits:

.. list-table::
   :header-rows: 1

   * - Unit
     - Flop bits
     - Logic that does not scale with the configuration
   * - ``tu_shaper``
     - 20,901
     - per level a 54-bit bucket pipeline with a four-entry history and a
       16-entry event FIFO, 16 port shapers of 236 bits (3,776 bits, just
       under the macro limit), 256-slot wheel heads (``Slots`` in
       ``tu_shaper_wheel``)
   * - ``tu_admit``
     - 8,903
     - 16 threshold and 16 WRED profiles (4,656 bits, one per value of the
       4-bit profile fields of ``queue_profile_t``), port limits and port bytes
       for 16 ports (``MaxPorts``), the E3 and E4 copies, six 16 × 12 WRED
       multipliers
   * - ``tu_node_sched``
     - 7,101
     - port-level and pause lists for 16 ports. The subscriber and group
       lists scale, but each is under 4,096 bits and so in flops
   * - ``tu_stats``
     - 5,301
     - 16 drop-reason counters of two 64-bit words (``NumReasons``), the
       forwarding stages of the three banks
   * - ``tu_qm``
     - 3,099
     - three row copies of the decisions in flight, 8 classes wide
   * - ``tu_meter``
     - 2,313
     - four 20 × 16 multipliers, the four-entry result history
   * - ``tu_cfg``
     - 2,008
     - the 8-entry shadow batch (``BatchEntries``)
   * - ``tu_class_sched``
     - 1,886
     - eight rounds multipliers and eight quantum multipliers at S4
       (``ClassSlots``), most of the unit's logic
   * - ``tu_port``
     - 1,143
     - credit counters and holds for 16 ports (``MaxPorts``)

Even if synthesis removes a large share of these bits, the flops and the
fixed arithmetic beside them come to several times the 30,000 to 40,000
cells that the stock flow routes in about an hour, so no choice of the
configuration fields brings the whole top within it. A one-hour layout needs the units placed and routed one
at a time, or parameters that the configuration struct does not have (listed
in the known issues).

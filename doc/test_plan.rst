Test plan
=========

Turin-TM is verified at the top level by one SystemVerilog testbench under
Verilator. Every run drives the product-size ``tu_tm`` from random initial
state, with assertions on, and a behavioral buffer, MAC and pause source
around it. A transaction-level reference model of the whole scheduling tree
(``tu_model`` in ``dv/model/tu_model_pkg.sv``) watches the pins and checks
every descriptor. It is written from the interface specification and never
from the RTL. Several units also have unit benches of their own, described
below.

Reference model
---------------

The model is fed by the testbench monitors. It sees every accepted beat, every
descriptor on the dequeue bus, every credit return taken, every change of
``pause_i``, every successful register write and every table write that ended
with result 0. It keeps a mirror of the configuration with the reset values of
the specification, and it drops all state when ``rst_ni`` is asserted.

For each accepted beat the model predicts the outcome, the drop reason, the
color and the port:

- A length of 0 or above 9,216 B, or a queue number at or above 32,768, is a
  drop with reason 1. A bad queue number leaves on port 0.
- A queue whose profile has its enable bit clear is a drop with reason 2.
- Every other beat is metered and admitted as the Metering and Admission
  sections of the interface specification give it (``tu_admit_model`` in
  ``dv/model/tu_model_admit.svh``). The meter of the queue profile is refilled
  to the tick and colors the beat by RFC 2698. Reasons 3 to 9 are then tested
  in order with the bytes held by the queue, its port and the buffer, the
  descriptors in use, the EWMA average and the LFSR value that belongs to the
  beat's place among the beats taken since reset.
- Without a meter the color follows the drop precedence (0 green, 1 yellow, 2
  and 3 red).
- The port is the group map of the subscriber map of the queue.

Admission window
----------------

The model cannot see the cycle in which admission runs. For every beat it
keeps the earliest and the latest first cycle of the admission slot, 7 and 8
cycles after the beat was taken and at least one slot after the beat before
it, and it decides the beat once the bus has passed the latest. A dequeue
leaves the bus one cycle after its release, so one seen 3 or more cycles
before the earliest slot start counts for the beat, one seen at or after the
latest does not, and one in between gives a low and a high count. Each bound
is widened by one cycle for the sampling at the pins.
A drop reason is allowed when it applies at the high counts and no earlier
reason applies at the low counts. Admission is allowed when no reason applies
at the low counts. The average is kept as a low and a high value in the same
way. The meter is refilled to the earliest and the latest tick the beat can
see, from two timings of the tick boundaries: the earliest and the latest that
the end of reset and the cycles of ``TICK`` writes allow, with the rule of the
specification for the tick in progress at a write.

A discard must leave five cycles after the start of its admission slot, so a
beat that may be admitted or dropped is counted as held until its discard is
seen or that cycle has passed without one. The report line ``admission decisions,
N of them open to more than one outcome`` gives how often a bound was used.
With dequeue disabled, or with no dequeue near the beat, every prediction is
exact, and the directed admission tests are written that way.

A meter is kept as a set of possible states, each with the colors it gave to
beats that have not left yet. A beat that can see two ticks is metered in
every state at the earliest, middle and latest tick. States that agree once
refilled to the latest tick are merged, and the others are kept, because the
tick at which a full bucket starts to drain shifts every later refill. A color
seen on the bus removes the states that did not allow it, and a color that no
state allowed is an error. The report counts the states dropped past a limit
of 16. Beats still inside the block when the testbench learns of a table or
``TICK`` write are decided under the old entry, so our tests make such writes
between bursts.

Every descriptor on the dequeue bus is checked as follows:

- It was taken and has not left before, so a descriptor is dequeued or
  discarded exactly once. With ``expect_drain`` set, ``final_check`` reports
  every descriptor still inside.
- A dequeue is the oldest admitted descriptor of its queue.
- Length, queue, handle, color, port and drop reason match the prediction. A
  dequeue may also leave on the port of the current tree map, because a group
  whose backlogged subscribers all wait on the wheel can move with its
  descriptors, and its credit and port shaper are then those of that port.
- The credit returned to the port, less every length dequeued on it, covers
  the length. The model adds returns when they are taken and deducts lengths
  when they leave, so its count is never below the block's.
- Its class is not paused on its port for more than 16 cycles.
- A discard leaves five cycles after the start of its admission slot, within
  the slot bounds above.
- No dequeue leaves more than 32 cycles after ``CONTROL`` has cleared dequeue
  enable or a port entry has cleared port enable, and no beat is taken more
  than 32 cycles after enqueue enable has been cleared.

Counters and shadow batch
-------------------------

The model counts every event of the statistics section from the pins. A
dequeue adds to the enqueue and dequeue counters of its queue, and a discard
to the drop counter of its queue (for a queue number below 32,768) and of its
reason. Each event keeps the cycles that place it against a counter command:

- a dequeue or a drop is before a command that starts after its bus cycle
- an enqueue or a drop is before a command that starts 32 cycles or more after
  its beat was taken, with that time stretched to 32 cycles after any batch
  commit that overlaps it
- a dequeue or a drop on the bus after ``TABLE_STATUS.done``, and an enqueue
  or a drop whose beat is taken after it, is after the command

The testbench gives every counter read the cycle of its ``TABLE_CMD`` write and
the cycle of the status read that saw done. A read must lie between the events
that must and may have been counted since the previous read with clear. Once
traffic has stopped, the values read with clear plus a final read must equal
the events exactly, modulo 2\ :sup:`64`. A write is placed like a read and
starts a new period from the written value. When an event may fall on either
side of the last write, the exact sum is not checked, because the events it
overwrote are unknown.

The model stages an entry when the stage command ends with result 0. A
stage for a table and index that the batch already holds replaces that entry
in its place. The model writes the batch to its configuration mirror at the
first ``BATCH_STATUS`` read that shows the commit ended, and only then judges
the outcome, because a tree-map check depends on the decisions that finish
inside the commit. It checks the entries in staging order with the rules of a
single write (class quantum, node quantum against 9,216 B plus the overhead,
meter and shaper rates and bursts at the ``TICK`` in force, the meter number
of a queue profile, and the tree maps), and the first refusal gives result 1
with its position and code. Result 2 is always an error, and ``BATCH_STATUS``
bits 23:16 must name every entry not written.

The pins do not show list membership, so the model decides a tree-map check
only where it can and otherwise allows both outcomes:

- A subscriber-map entry is refused when the subscriber holds a descriptor
  taken 24 cycles or more before the ``BATCH_CMD`` write that had not left by
  the end of the commit, since no decision starts during a commit. It passes
  when the subscriber has held no descriptor since reset.
- A group-map entry is refused when the group's PIR is surely positive and one
  of its subscribers is backlogged as above in an unpaused class with its own
  PIR surely positive. It passes when the group surely waits on the wheel, or
  when every subscriber of the group either surely waits on the wheel or has
  held no descriptor since reset.
- A node surely waits when its last charge left the model's bucket below
  minus one step of refill and the bucket turns positive more than 24 cycles
  after the ``BATCH_CMD`` write (one step and the 16 cycles in which the hold
  reaches the insertion channel). It is surely positive when it came back at
  least 36 cycles (the return lateness with two returns due and one step)
  before the write and no charge since left it within 40 cycles of refill of
  zero, and its shaper entry was not written in the 8,228 cycles before.

Tests that need an exact prediction commit tree-map entries only for nodes
that are backlogged or have been idle since reset. A commit whose batch holds
a value out of range is also checked against the result that the interface
specification gives it (``batch_commit_expect`` in ``test_batch_errors.svh``).

The pins place the write of each entry only between the ``BATCH_CMD`` write
and that read, so rate entries are applied with that span:

- A shaper entry settles both buckets at the old rates up to the end of the
  span, and a rate increase is granted from its start. The model therefore
  never holds a node below what the block may have given it, and its
  overdraw check stays sound across the change.
- A meter entry splits every kept meter state over each tick of the span,
  refilled at the old rates up to that tick, and then takes the new fields.
  Colors seen later remove the states that disagree, as for a beat that can
  see two ticks.

Scheduling checks
-----------------

The model does not predict the order of decisions. It checks the policy rules
with the in-flight allowance of the specification, which we express as the
following figures.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Use
   * - Strict window
     - 48 cycles
     - strict work taken this long ago, and unpaused this long, is visible to
       every decision that reaches the bus
   * - Pause window
     - 16 cycles
     - limit from a pause rising to the last dequeue of the class
   * - Decisions in flight
     - 4
     - extra packets a child can receive beyond its DRR turn
   * - Control window
     - 32 cycles
     - settling time of a ``CONTROL`` or port-enable write

Strict priority is checked at two levels:

- On a port, no packet that is not strict work leaves while a strict packet of
  the port has waited longer than the strict window. Strict work is a packet
  of a strict class, of a subscriber configured strict or of a group
  configured strict.
- Within a subscriber, no DRR class leaves while a strict class has waited
  longer than the strict window, and no strict class leaves while a higher
  strict class has.

DRR shares are checked at the class, subscriber and group levels. For two
children of one parent that stay backlogged and unpaused over an interval, the
service of each in quanta (bytes at the class level, bytes plus overhead at
the node levels) may differ by at most

  4 + 5 (L\ :sub:`i` + o) / Q\ :sub:`i` + 5 (L\ :sub:`j` + o) / Q\ :sub:`j`

where L is the largest packet the child has seen, Q its quantum and o the
positive overhead. The bound follows from the deficit limits of the
specification with four decisions in flight. A child counts as backlogged only
while it holds more than eight descriptors, because the last few taken can
still be in the intake FIFO and the enqueue stages, where the block cannot see
them. Node-level checks leave out
subtrees with any strict setting, because the specification does not say
whether strict service is charged to a node deficit. Group-level checks run
only when no strict setting exists at all.

A change of a quantum, a strict bit, a map entry, the overhead or a pause
restarts the intervals. A test that changes the configuration under traffic
can hold the policy checks with ``set_policy_checks``. Conservation, order,
credit and pause stay checked throughout.

The empty decisions and rotations of the class level are not visible at the
pins and are not checked by the model.

Shaping checks
--------------

The model keeps the CIR and PIR bucket of every subscriber, group and port in
exact time. A rate field is turned into the step rate of the specification
with the ``TICK`` in force when the entry is written, and a later ``TICK``
write changes no stored rate. A field of all zeros is open, and an open
bucket stays at its burst and is never charged. Every dequeue charges its
length plus the overhead to the other buckets of its subscriber, group and
port at the cycle it appears on the bus. A write settles the buckets at the
old rate up to the write and caps them at the new bursts. Both buckets are
raised to −1,048,576 B before a refill.

- No shaper sends beyond its bucket. Before its charge, the PIR bucket of each
  node on the path must be above minus the refill of 40 cycles. The check in
  the block is exact at its step of 8 cycles, which can run up to one step
  ahead of exact time, and the model charges a dequeue up to 32 cycles after
  that check, so an older decision charged late can cost the model the
  refill of that delay at the burst cap.
- A rate increase is granted over the 256 cycles before its write completes,
  because the block takes the entry somewhere inside the command.
- A strict packet counts as waiting for the strict check only once every PIR
  bucket on its path has been positive for the strict window plus 36 cycles,
  the return lateness with two returns due and one step.
- A subscriber or group with a bucket that is not open is left out of its
  parent's DRR share check, because its own shaper or its committed tier sets
  its share there.

Returns are timed from the cycle at which the model's PIR bucket turns
positive. The specification allows 24 + 2 × n cycles from the start of that
step with n returns due, and that step can start one step before the
model's cycle. Our tests take n as 2 and add 48 cycles from a return to the
first departure on an otherwise idle port, the figure of the strict window.
A wait that begins within 8,192 cycles after a write of its node may return
up to 8,192 cycles later than that, so rates are measured from after it.

Rates are measured from departures. After a test starts measuring a node, the
measurement waits for a charge to spend the node's PIR bucket at least 8,228
cycles after the node's last write (or, for a node
that never spends it, 100,000 cycles plus one cycle per byte of burst), leaves
out one more departure, and then takes the bytes charged (length plus
overhead) from that departure up to the last one over the cycles between the
two. The burst is
thus left out, and a few packets give an exact rate at low rates. Lateness
does not add up, because a late node finds more in its bucket, so the error
is at most the refill over one late return against the bytes of the span.
The windows hold at least 100,000 cycles, and at least two packets at 64 kb/s
and eight elsewhere in ``make test-shaping``.

Measurements
------------

The model keeps, over a window opened by ``window_start``, the bytes and
packets out per queue, subscriber, group and port, and the maximum and mean
wait (accept to dequeue) per queue. For queues under ``watch_wait`` it keeps
every wait with the bytes of its own queue ahead of it. It also counts the
dequeues that leave a queue empty, so a share test can prove that both sides
stayed backlogged over its window. Tests print their figures as ``RESULT``
lines.

The DRR share of two backlogged queues is measured over whole turns
(``policy_share_window``, used by ``drr_class``, ``drr_node``,
``jumbo_small_quantum``, ``config_midtraffic`` and ``batch_quantum_down``).
When the window closes, the testbench takes the dequeues of the two queues
in the order they left the port. A turn of the first queue starts where one
of its packets follows a packet of the second, and the bytes of both are
counted from the first such start in the window to the last. Both queues are
then cut at the same point of the DRR round, so each received exactly one
quantum per round in between, and the only error left is the change of the
deficit each carries across the two edges. From the interface that change is
less than one maximum packet per queue at class level, and less than one
maximum packet plus the four packets in flight (46,080 B with no overhead)
at node level. A window must be long enough for this to stay well under
the 1% of the share target.

Bytes counted between arbitrary cycles are not the interface's share. Such a
window also holds part of a turn of either queue with its packets in flight,
and it closed only at the next top-up, up to 64 cycles late. With node quanta
of 27,648 B these terms came to 1.25% of a 3 MB window in
``batch_quantum_down`` (0.9876 against 1.00) while every turn kept the DRR
rules, and a shift of the block's timing by one decision slot was enough to
move the figure across the limit.

The slot breakdown of ``shape_mixed_port`` comes from a measurement hook,
not from the pins. ``tb_top`` reads the top's internal nets ``slot_outcome``
and ``slot_outcome_valid`` (the node scheduler's outcome of each decision
slot at its apply, ``tu_pkg::slot_outcome_e``) by a hierarchical reference,
and the testbench counts each outcome over the window. No check of the
model uses it, and the design is unchanged by it.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition
   * - ``drr_class``
     - subscriber 1, classes 0 and 1 at 1,500 and 4,500 B, both backlogged with
       the 64, 500, 1,500 and 9,216 B mix, port credit the only limit
     - bytes 1:3 within 1% over 3 MB of the lighter class
   * - ``drr_node``
     - subscribers 8 and 9 of group 1 at 9,216 and 27,648 B, overhead 0, the
       mix, backlogged; then both at 9,216 B with subscriber 8 sending single
       9,216 B packets one at a time and subscriber 9 backlogged with 64 B
     - bytes 1:3 within 1%, then each subscriber at 50% within 1% over 100
       whole turns
   * - ``strict_wait``
     - ports 2 and 3, one strict class each offered 256 B packets at 10% of
       the port rate, arriving in the same cycle on both ports, against 9,216
       B bulk from two classes and another subscriber of the port
     - every strict wait within one maximum packet at the port rate, plus its
       own class backlog at the port rate, plus 48 cycles
   * - ``jumbo_small_quantum``
     - class quantum 64 B with 9,216 B packets, sibling at 192 B with the mix
     - a lone jumbo leaves at most one slot after a lone 64 B packet, and
       bytes 1:3 within 1%
   * - ``empty_at_visit``
     - a class at 2,000 B empties during its visit after one 100 B packet,
       then gets three 1,000 B packets against a 640 B sibling of 64 B packets
     - two refill packets back to back, exactly ten sibling packets, then the
       third
   * - ``config_regs``
     - every register, every built table, the counter tables, error
       responses, commands during initialization, the register header's
       offsets and fields
     - reset values, read-back, ``pslverr`` and result codes as specified, a
       command on tables 8 to 11 that ends, refused or answered
   * - ``config_midtraffic``
     - a class quantum change and a strict-mask change on a backlogged
       subscriber
     - shares 1:1, then 1:3, then nothing to the DRR class while the strict
       class is backlogged, then 1:3, nothing lost or reordered
   * - ``tree_map``
     - subscriber-map and group-map writes for backlogged and idle nodes
     - result 2 while backlogged, later traffic of moved nodes on their new
       port, retry accepted once drained
   * - ``stats_counters``
     - random traffic on 1,024 queues over every port with random pauses,
       bad lengths, bad queue numbers and four disabled queues, 480 counter
       reads (409 with clear) during traffic
     - every read within the model's bounds, then the touched queue rows, a
       draw of 4,096 rows (those untouched are read) and the 16 reason rows
       exact. Reading all 98,304 rows through APB would take about 2.5
       million cycles, so the rest are not read
   * - ``stats_wrap``
     - the three rows of one queue and one reason row written just under a
       carry out of bit 31 or a wrap of bit 63, then three packets and two
       bad-length drops
     - every row equals the written value plus the events modulo
       2\ :sup:`64`, reads zero after a read with clear, and every row reads
       zero after a reset, the first read started in the first cycle after it
   * - ``stats_back_to_back``
     - one queue taking and sending a packet every slot for 20,000 packets
       while its enqueue and dequeue rows are read with clear back to back and
       written every 64th read, then 4,000 beats back to back in random order
       of admitted, bad-length, bad-queue and disabled-queue beats for one
       subscriber
     - one dequeue per slot, every read within the model's bounds, every
       count exact except on the rows written under traffic
   * - ``stats_full``
     - no credit, 65,736 beats of 1 to 256 B on 48 queues over every port,
       reads with clear of the no-descriptor reason row while they arrive,
       then credit and drain
     - at least 200 discards for no descriptor, the reason row and every
       touched queue row exact
   * - ``batch_weights``
     - port 1 backlogged from two classes of subscriber 8 and one of
       subscriber 9, the other ports loaded, then a batch of eight (class
       quanta reversed, subscriber and group quanta raised, and two queue
       profiles that swap their enables) committed while 240 beats alternate
       between the two queues
     - class and node shares 1:3 within 1% before and reversed after, the
       beats admitted with the old profiles all ahead of those with the new,
       no discard on the wrong side of the end of the commit, and the
       counters of the two queues and of reason 2 exact afterwards
   * - ``batch_quantum_down``
     - subscribers 8 and 9 backlogged at 27,648 B each, then 41 batches that
       swap their quanta between 27,648 and 9,216 B under load
     - shares 1:1 before and 1:3 after the last batch within 1%, each over
       whole turns and 30 MB of the lighter subscriber, no assertion
   * - ``batch_errors``
     - a batch with a subscriber move of a backlogged subscriber, one with a
       group move, a commit of nothing, a ninth stage, a commit, discard and
       table command during a commit, both command bits, no strobe 0, refused
       stages, a short node quantum second in a batch of eight stages with
       WRED, port, class and profile entries and two stages for one class
       (seven slots), a class quantum of 63 last in the same batch, the
       corrected batch, and ``TICK`` and ``OVERHEAD`` writes during a commit
     - results, failing entry and code as specified, ``pslverr`` where
       specified, every table entry read back, every entry of a refused
       batch unchanged, the corrected batch written whole, ``TABLE_STATUS``,
       ``TABLE_CMD`` and the data registers unchanged by a commit, ``TICK``
       and ``OVERHEAD`` unchanged by the refused writes
   * - ``batch_atomic``
     - port 1 backlogged as in ``batch_weights`` with the other ports loaded,
       then under that load a batch of eight (class quanta reversed, node
       quanta raised, two queue profiles swapping their enables, a meter)
       whose first entry also sets the strict bit of class 0 of subscriber 8
       and whose last entry is a meter with PIR just above 100 Gb/s, the same
       with a class quantum of 65,537 last, and the corrected batch, each
       commit met by 120 to 240 beats alternating between the two queues
     - result 1 naming entry 7 with code 3 for both refused batches, every
       witness admitted with the old profiles and every entry read back
       unchanged after them, class and node shares 1:3 within 1% before,
       between and (reversed) after, and the corrected batch written whole
       with its witnesses in one cut, all under the model's admission and
       scheduling checks
   * - ``batch_atomic_shaper``
     - as ``batch_atomic`` with subscriber 16 shaped to 2 Gb/s and
       backlogged with 9,216 B packets, and a batch that raises it to 5 Gb/s,
       changes a group shaper, a profile and the DRR weights, and ends with a
       shaper entry whose PBS is 1,000 B
     - result 1 naming entry 7 with code 3, every entry unchanged, the
       subscriber at 2 Gb/s within 1% over 300,000 cycles after the refused
       batch under the model's overdraw check, then 5 Gb/s within 1% after
       the corrected batch, with the shares as in ``batch_atomic``
   * - ``batch_length``
     - eight shaper entries committed idle, then eight mixed entries (one
       shaper) and eight shaper entries, each committed after 64 descriptors
       are posted, then
       two stages of the shaper entry of idle subscriber 16 with a PBS of
       1,500 B and then 1 MB
     - ``BATCH_STATUS.busy`` low within 40 + 48 × n + 104 × s cycles of the
       ``BATCH_CMD`` write, bits 23:16 zero, one entry staged after the
       repeated stage and a PIR bucket above 1,000,000 B after its commit
   * - ``batch_group_returns``
     - subscribers 160 to 165 of group 20 backlogged with 64 B packets under
       PIRs of 400 to 600 Mb/s in steps of 40 Mb/s with a 1,500 B burst, so
       they spend and come back from the wheel out of step every few hundred
       cycles, with random traffic on every port. 160 batches of a class
       entry, the group map of group 20 rewritten with its own port, and a
       node entry, each committed after a random wait of up to 400 cycles,
       then 40 more with a first packet of idle subscriber 166 taken up to 40
       cycles before the ``BATCH_CMD`` write
     - never result 2, every commit as the model allows, the class and node
       entries read back new after result 0 and old after result 1, at least
       40 commits with a return due between the ``BATCH_CMD`` write and the
       end of the commit, and at least 20 that the model decides as written
       because every backlogged subscriber waits on the wheel
   * - ``group_move_waiting``
     - ports 4 and 5 limited to 20,000 B, subscribers 160 to 163 of group 20
       under a 50 Mb/s PIR with a 1,500 B burst sent 24 packets of 64 B each,
       so each waits on the wheel with packets queued. The group is moved to
       port 5 by a single write, drained, and both ports are filled to their
       limit with dequeue disabled. Then 8 more packets each, and a batch of
       the group map back to port 4 and a class entry
     - result 0 for both moves, every held packet on the new port, and on
       each port after each drain two 9,216 B packets and one of 1,568 B
       admitted and one of 1 B dropped with reason 6, which holds only if
       each dequeue was released from the port that admitted it
   * - ``shape_spent_writes``
     - Subscriber 40 and group 7 are each shaped to a 1 Gb/s PIR with a
       1,500 B burst and spent by one 9,216 B packet, which leaves them
       waiting for about 24,800 cycles. The idle subscriber is moved to group
       6 and then gets four 64 B packets. The group, spent with two more
       9,216 B packets of subscriber 56 queued, is moved to port 8, and after
       its return and second spend its PIR is raised to 10 Gb/s. The
       subscriber is then spent with a 64 B packet queued, a move back to
       group 5 is tried, and its PIR is lowered to 500 Mb/s. The idle
       subscriber is spent once more and moved back by a one-entry batch.
       Group 7 is then opened with 200 packets of 1,500 B queued below it,
       and a move of it is tried by a single write and by a batch. Last,
       group 7 is set to 10 Gb/s with 1,500 B packets, so it spends on every
       packet and waits about 490 cycles, and it is moved between ports 7
       and 8 26 times by a single write and 26 times by a batch, the
       ``TABLE_CMD`` or ``BATCH_CMD`` write placed from 96 cycles before to
       60 cycles after the model's refill
     - Both moves of waiting nodes and the batch move of the idle waiting
       subscriber end with result 0. The move of the backlogged subscriber
       ends with result 2, and those of the listed group with result 2 and
       with batch result 1, entry 0, code 2. The packets leave on the new
       ports. Each departure that ends a wait leaves no earlier than the
       model's bucket allows and within the return lateness of four entries
       due, the node scheduler's 6 cycles for each of them and for the
       return, and 48 cycles, counted from the refill (from the fall of busy
       for a return due inside a commit). After a rate write the departure
       may instead come up to W + 24 + 2 × 4 + 48 cycles after the write
       began, with W 24,600 cycles at subscriber and 3,100 at group level. In
       the timed moves a group that surely waited through the command (its
       refill step starts after the command is done, or 16 cycles after the
       ``BATCH_CMD`` write) must be moved. Otherwise result 0 and result 2
       (batch result 1 with code 2) are both allowed, and the next
       departure must leave on the port that the result names
   * - ``shape_excess_committed``
     - Subscriber 72 at CIR = PIR of 30% of the decision slots (40.32 Gb/s
       with 64 B packets and the 20 B overhead) beside subscribers 73 to 104
       at the minimum CIR and a PIR of 55% of the slots shared evenly
       (2.31 Gb/s each), all with 1,500 B bursts, moved into group 9 on
       port 9 and kept backlogged with 64 B packets for 200,000 cycles
     - The committed subscriber within 1% of its CIR and each of the 32
       excess subscribers within 1% of its PIR, with every queue backlogged
       through the window
   * - ``shape_return_activations``
     - Subscribers 0, 8, ... 56 (ports 0 to 7, one on each) at PIRs of 0.6
       to 1.3 Gb/s with a 1,500 B burst, each with 1,200 packets of 64 B
       queued. For 16,000 cycles nothing else arrives. Then for 100,000
       cycles one beat per slot goes to the class queues of ports 8 to 15
       in an order that visits each of the 16,384 queues once before any
       queue again, so nearly every beat brings an activation
     - Every departure that ends a wait, timed from the model's refill, is
       within the return lateness of the interface with n counted from the
       other shaped subscribers due by then and not yet seen back, one step,
       48 cycles for the pick, and the node scheduler's 6 cycles for the
       return and for each return counted. The test also reports how many
       returns exceed the bound without those 6-cycle terms. At least three
       beats in four slots over the second phase (the node scheduler may
       hold intake one slot in four), each shaped subscriber within 1% of
       its PIR over it, at least 500 returns in it, and no shaped queue
       runs dry
   * - ``batch_shaper_crowded``
     - Subscribers 512 to 575 (groups 64 to 71, ports 0 to 7) at a 10 Gb/s
       PIR with a 1,500 B burst. With dequeue disabled each gets one
       spending packet near 4,000 B and one of 64 B, and dequeue is then
       enabled. Trial rounds trim each spending packet by its refill time
       until at least 48 waits end in one 4-step window. Eight shaper
       entries of waiting subscribers (PIR open, 100 Gb/s, 1 Gb/s, burst
       doubled, two each) are staged before the last round and committed
       300 cycles before that window, with random traffic on ports 8 to 15
     - Result 0 and ``BATCH_STATUS.busy`` low within 1,256 cycles, every
       subscriber's 64 B packet out, each written entry read back as
       written, and each return within the return lateness of 64 returns
       due, one step, the node scheduler's 6 cycles for the return and for
       each return due, the 800 cycles the interface allows for a crowded
       wheel, 48 cycles and the 16,400 cycles by which a write of a waiting
       node can delay the other returns of its level, from the later of the
       refill and the fall of busy. A written node may instead return up to
       155,700 + 24 + 2 × 64 cycles after the fall of busy, plus one cycle
       for each wait of the crowd. No shaper is overdrawn
   * - ``shape_crowded_rewrite_delay``
     - Subscribers 0 to 4,031 (groups 0 to 503, every port) are shaped to
       640 Mb/s on both CIR and PIR with 1,500 B bursts, so a spend arms two
       wheel records. Group quanta are raised to 1,000,000 B so that no group
       rotates within a round. Each subscriber gets one spending packet and
       one 64 B witness with dequeue disabled, and trim rounds set the length
       of each spending packet by its departure so that the waits, at least
       20,000 cycles long, end in one 4-step window. Subscribers 4,032 + 8k
       (ports 8 to 15) run beside the crowd at 0.6 to 1.3 Gb/s with 64 B
       packets. A control round has no write. In each of two written rounds
       the crowd node nearest the middle of the window is raised to 10 Gb/s
       by a single write 500 cycles after the last spend, while it waits. The
       second written round lengthens every spending packet by 3 B, which
       moves the crowd half a slot later, so that one of the two rounds has
       the whole crowd in one wheel slot of the block
     - At least three quarters of the crowd's waits in one 4-step window.
       Every return other than the written one, timed from the model's
       refill to the departure that ends the wait, within one step, 24 + 2 ×
       n cycles with n counted from the returns due by then and not yet seen
       back, the node scheduler's 6 cycles for the return, for each return
       counted and for the table command, 2 cycles for the command, 800
       cycles for the crowded wheel, 4 cycles for each bucket left not
       positive by a charge since the write, 48 cycles for the pick, and in
       the written round 16,400 cycles when the write falls in the W before
       the due step. The written node within that bound from its new refill
       or within W = 24,600 + 24 + 2 × n cycles of the ``TABLE_CMD`` write,
       plus one cycle for each bucket left not positive since the write and
       48 cycles, whichever is later. The worst lateness of the background
       and of the crowd in both rounds is reported, and the difference
       between the rounds is the delay of the write
   * - ``batch_pause_release``
     - Port 3 with a MAC at 32 B per cycle. In each of six rounds class 2 of
       the port is paused, subscribers 24 and 26 get twelve 1,500 B packets
       each in class 2 only, so both park, and class 0 of subscriber 25
       stays backlogged with 1,500 B packets. A batch of eight is committed:
       the class entry of queue 210 (subscriber 26, class 2), strict in even
       rounds and not in odd ones, the node quanta of subscribers 24 and 25
       swapped between 16,384 and 49,152 B, and five shaper entries of idle
       subscribers 112 to 116. Class 2 is released 24 cycles after the
       ``BATCH_CMD`` write in the first round and later in each round after,
       up to 32 cycles before the busy time that the first commit showed
     - Result 0 and ``BATCH_STATUS.busy`` low within 40 + 48 × 8 + 104 × 5
       = 944 cycles. Each release after the ``BATCH_CMD`` write and at least
       16 cycles before the last read that showed busy. No released packet
       out before that read, every released packet out once and in order,
       and in the strict rounds the last packet of subscriber 26 within one
       9,216 B packet and its own 18,000 B at the port rate plus 48 cycles
       (899 cycles) of the first read that showed the commit ended. Every
       entry reads back as written, under the model's strict, pause and
       share checks
   * - ``batch_pause_release_strict``
     - ``batch_pause_release`` with strict work that was strict before the
       pause: class 7 of subscriber 24 is strict from the start, and each
       round pauses classes 2 and 7 and queues ten 64 B packets in class 7
       beside the class 2 packets of subscribers 24 and 26. The batch holds
       class entries of the three paused queues with new quanta (the strict
       bit of queue 199 kept), the two node quanta swapped and three shaper
       entries of idle subscribers, and both classes are released at six
       offsets inside the commit
     - Result 0, busy within 40 + 48 × 8 + 104 × 3 = 736 cycles, each
       release inside the commit as in ``batch_pause_release``, no released
       packet out before the last busy read, the last strict packet within
       one 9,216 B packet and 640 B at the port rate plus 48 cycles (356
       cycles) of the first read that showed the commit ended, every
       released packet out once and in order, and every entry read back as
       written
   * - ``pause_strict_write``
     - ``batch_pause_release`` without a batch: on port 3, with subscribers
       24 and 26 parked on a pause of class 2 and subscriber 25 backlogged
       in class 0, a single write sets the strict bit of queue 210
       (subscriber 26, class 2), and the pause is released 1,000 cycles
       later. If packets are still held after 20,000 cycles, the strict bit
       is written back and, 20,000 cycles later, the class is paused and
       released again
     - The twelve packets of queue 210 out within 898 cycles of the
       release (one 9,216 B packet and 18,000 B at the port rate plus 48),
       every packet out once and in order. The test reports how many are
       still held after the write back and after the second release
   * - ``pause_strict_write_active``
     - ``pause_strict_write`` with class 0 of subscriber 26 (queue 208) kept
       backlogged as well, so that subscriber never parks
     - The twelve packets of queue 210 out within 898 cycles of the release.
       The test reports the bulk packets of the port that leave between the
       first and the last of them
   * - ``strict_write_backlogged``
     - No pause. On port 3 (MAC at 32 B per cycle) class 0 of subscribers 25
       and 26 stays backlogged with 1,500 B packets, queue 210 gets twelve
       1,500 B packets as bulk work, and 300 cycles later a single write sets
       its strict bit
     - The packets of queue 210 still queued at the end of the write out
       within one 9,216 B packet and their own bytes at the port rate plus
       48 cycles of it, the strict wait with the write in place of the
       arrival. The test reports the bulk packets of the port that leave
       before the last of them
   * - ``strict_group``
     - Port 3 with a MAC at 32 B per cycle. Group 3 is written strict
       (group node table) while groups 19 and 35 stay backlogged in class 0
       with 9,216 B packets. Subscriber 24 of group 3 gets a hundred 256 B
       packets in its bulk class 2 at 10% of the port rate, then twelve
       1,500 B packets at once. The port then runs at 256 B per cycle with
       all three groups backlogged with 1,500 B packets for 4,000 cycles,
       and the strict bit is cleared under that backlog. The same is then
       done with subscriber 24 written strict (subscriber node table) beside
       its siblings 25 and 26, with group 3 the only group of the port
     - Node levels of the interface set the tier and the strict wait sets
       the figure. Every packet of the strict node within one 9,216 B packet
       and the bytes of its queue ahead of it at the port rate plus 48
       cycles. No bulk packet of the port leaves ahead of it (the model's
       strict check), and at most four 1,500 B bulk packets, the decisions
       in flight, leave over 4,000 cycles in which it stays backlogged.
       After the clear, the DRR rule sets the shares:
       the node and its two bulk siblings 1:1:1 within 1% over a window in
       which the first sibling sends 3,000,000 B, all three backlogged. The
       test reports the bulk bytes while the node is backlogged and the
       first bulk packet after the clear
   * - ``strict_group_pause``
     - Port 3 with a MAC at 32 B per cycle and group 3 strict, with groups 19
       and 35 backlogged in class 0 with 1,500 B packets. Class 2 of the
       port is paused, subscriber 24 of group 3 gets twelve 1,500 B packets
       in class 2 and, 2,000 cycles later, four in class 0, and class 2 is
       released 2,000 cycles after that
     - The Pause section and the strict wait set the figures. No class 2
       packet out during the pause. The class 0 packets, unpaused strict
       work, each within one 9,216 B packet and the other three at the port
       rate plus 48 cycles (477 cycles). After the release the twelve class
       2 packets out within one 9,216 B packet and their 18,000 B at the port
       rate plus 48 cycles (898 cycles), with no enqueue. The test reports
       the bulk packets of the port between the release and the last
   * - ``class_write_pair_flood``
     - Port 3 with a MAC at 32 B per cycle, class 0 of subscribers 25 and 26
       backlogged with 1,500 B packets, and intake fed one 64 B beat per
       slot, each to a queue of ports 8 to 15 unused for 16,384 beats (as in
       ``shape_return_activations``). Queues 210 (subscriber 26, class 2)
       and 197 (subscriber 24, class 5) get twelve 1,500 B packets each, and
       300 cycles later two class writes set their strict bits, the second
       ``TABLE_CMD`` sent on the first status read that shows the first
       done. Only flood beats are taken from 100 cycles before the writes. A
       second round adds seven subscribers of ports 0 to 7 held by PIRs of
       0.6 to 1.2 Gb/s with a 1,500 B burst, so that wheel returns compete
       with the activations
     - Node levels of the interface: from the end of its write each class's
       queued packets are strict work, so the last of them within one
       9,216 B packet and the strict bytes of both classes (its own at its
       write, the other's at the second write) at the port rate plus 48
       cycles. Every packet out once and in order (the model). The
       interface gives no bound for a class write, so the test reports the
       cycles from each ``TABLE_CMD`` write to the status read that showed
       done, the beats taken per slot across the writes and the bulk packets
       of the port between the second write and the last strict packet
   * - ``shape_drr_sibling_waiting``
     - Subscriber 48 sends 9,216 B packets under a 15 Gb/s PIR beside
       subscribers 49 and 50 of its group, unshaped, with 64 B packets and
       node quanta of 10,000 and 30,000 B, all backlogged on port 6 with a
       MAC at 16 B per cycle. First subscriber 48 has a quantum of 60,000 B
       and a 32,768 B burst, so its PIR holds it below its quantum share.
       Then its quantum is 10,000 B and its burst 10,000 B, so its quantum
       share (about 12.7 Gb/s) is under its PIR but each of its packets
       still leaves its bucket below one packet. Each phase measures a
       window in which subscriber 49 sends 2,000,000 B
     - In the first phase the shaping rule sets the figure: subscriber 48 at
       its PIR within 1%, with the burst longer than both siblings' turns at
       the port rate. The DRR rule sets the 1:3 of the siblings within 1%,
       and the light sibling's share of the charged bytes is recorded and
       must be at least its quantum share. In the second phase the DRR rule
       sets all three shares: subscriber 48 equal to subscriber 49 within
       1%, the siblings 1:3 within 1%, and subscriber 48 not above its PIR.
       Every queue stays backlogged through each window
   * - ``reset_on_wheel``
     - Subscribers 0 to 31 are shaped to 20 Mb/s and subscriber 32 to 1 Mb/s
       behind a 9,216 B packet, all with a 1,500 B burst, and the mix is sent
       to subscribers 0 to 39 at one beat per four cycles. After 20,000
       cycles the block is reset under that traffic. After initialization the
       traffic runs for 20,000 cycles more, and subscriber 32 is then set to
       100 Mb/s with a 1,500 B burst
     - At least 8 of the 32 surely waiting and subscriber 32 read as waiting
       before the reset. After it every table 11 entry of subscribers 0 to 32
       reads its reset value, each of them sends again, and subscriber 32
       sends exactly 18 packets of 64 B in its first burst and then its rate
       within 1%
   * - ``pause_parked``
     - Port 3 has a MAC at 32 B per cycle and class 7 of subscriber 24 is
       strict. Class 2 is paused and subscribers 24 and 26 get twenty
       1,500 B packets each in class 2 only, so both park. Then one 64 B
       packet each goes to classes 0 and 7 of subscriber 24, and class 2 is
       released 20,000 cycles later. Next, class 7 is paused with ten 64 B
       packets queued in it, while classes 0 of subscribers 24 and 25 stay
       backlogged with 1,500 B packets at equal node quanta for 300,000
       cycles, and class 7 is then released
     - Both new packets leave during the pause, the strict one within one
       maximum packet at the port rate plus 48 cycles, and both parked
       subscribers drain after the release. During the strict pause the two
       subscribers share 1:1 within 1% with neither queue emptied, and after
       the release the last strict packet leaves within one maximum packet
       and the strict backlog at the port rate plus 48 cycles
   * - ``batch_reset``
     - a ``BATCH_STATUS`` read in the first cycle after reset, a stage and a
       commit during initialization, a reset with three entries staged and a
       reset while a commit of eight holds the block under traffic
     - the read completes two cycles after the release, the commit waits for
       initialization, each reset empties the batch and leaves the tables at
       reset values, and traffic flows again
   * - ``batch_rates``
     - Port 1 is loaded as in ``batch_weights`` and the other ports carry
       the mix. Subscriber 16 is shaped to 2 Gb/s with 9,216 B packets,
       group 5 to CIR 4 and PIR 8 Gb/s with 1,500 B packets, subscriber 32
       to 1 Mb/s and parked on the wheel behind one 9,216 B packet, and
       queue 192 is policed by meter 7 at CIR 1 and PIR 2 Gb/s and offered
       8 Gb/s. A batch of eight is then committed under that load with the
       policy checks on. It reverses the class and node quanta, sets
       subscriber 16 to 5 Gb/s, group 5 to CIR 1 and PIR 3 Gb/s, subscriber
       32 to 1 Gb/s, and meter 7 to CIR 3 and PIR 5 Gb/s with larger
       bursts. The meter's beats stop during staging and restart after the
       commit, and 48 beats for port 1 wait at the intake while it runs.
     - Class and node shares are 1:3 within 1% before and reversed after,
       each over a window in which the lightest queue sends 3,000,000 B.
       Both new shaped rates are within 1% over 300,000 cycles of
       departures, counted from the third departure after the commit. The
       parked subscriber returns no earlier than the model's overdraw check
       allows and no later than its refill at 1 Gb/s plus 257 ticks and 216
       cycles. Every meter color and drop is as the model predicts, and the
       green and the green plus yellow bytes of each train lie within one
       burst, one packet and one tick of refill of CIR and PIR times its
       length. No shaper is overdrawn.
   * - ``shape_rates``
     - one case per mechanism, run at once on spare ports: subscribers at 1
       and 10 Mb/s (64 B), 100 Mb/s (9,216 B and mixed), 1 Gb/s (64 B), 10
       Gb/s (mixed, 1 MB burst) and 100 Gb/s (64 B), groups at 10 Mb/s and
       1 Gb/s, ports at 10 Gb/s and 50 Gb/s (9,216 B, 1 MB burst)
     - every rate within 1% of its setting
   * - ``shape_rate_change``
     - a backlogged subscriber moved from 1 Gb/s to 3 Gb/s to 400 Mb/s; a
       subscriber at 1 Mb/s parked on the wheel behind a 9,216 B packet, then
       set to 1 Gb/s
     - each rate within 1%, measured from 8,228 cycles after its write, and
       the parked node's first departure within 8,192 + 36 + 48 cycles of the
       cycle at which its bucket turns positive at the new rate, the bound
       for a node written while it waits
   * - ``shape_idle_wrap``
     - ``TICK`` 8, a subscriber at 10 Mb/s with a 1,500 B burst sends one
       burst, is idle for one timestamp wrap (2^20 steps of 8 cycles) plus up
       to 65,536 cycles, then gets 22 packets of 64 B. Over the same time
       subscriber 40 waits on the wheel behind a 9,216 B packet with a 64 B
       packet queued, at a PIR that makes its wait 131,072 cycles longer than
       the wraps
     - exactly 18 packets in each burst (1,500 B over 84 B charges), then the
       rate within 1%, and the 64 B packet of subscriber 40 within the return
       lateness of two entries due plus 48 cycles of its refill
   * - ``shape_committed``
     - group 4 at 40 Gb/s; subscriber 32 at CIR and PIR 16 Gb/s; subscribers
       33 and 34 at the minimum CIR, open PIR and node quanta 1:3; 1,500 B
       packets, all backlogged
     - subscriber 32 at 16 Gb/s within 1% although DRR alone would give it
       a fifth of the group, the group at 40 Gb/s, and the excess 1:3 within
       1%
   * - ``shape_committed_refill``
     - a group at 1 Gb/s with ten subscribers, the first at CIR 100 and PIR
       200 Mb/s, nine at CIR 100 and PIR 1,000 Mb/s, 1,500 B packets, all
       backlogged
     - the first subscriber at 100 Mb/s within 1%
   * - ``shape_empty_rounds``
     - subscribers at 20, 50 and 100 Gb/s, 1,500 B burst, class quantum 64 B,
       9,216 B packets
     - every rate within 1%
   * - ``shape_sibling_change``
     - subscribers 48 and 49 with node quanta 1:3, 64 B packets, port 6 MAC at
       16 B per cycle; subscriber 48 under a 10 Gb/s PIR for 20,000 packets,
       then opened
     - the 10 Gb/s within 1%, then bytes 1:3 within 1% over 2 MB of
       subscriber 48
   * - ``shape_sibling_control``
     - ``shape_sibling_change`` with no shaper written
     - bytes 1:3 within 1%
   * - ``shape_strict_wait``
     - as ``strict_wait`` on port 2, with the strict subscriber held to 10% of
       the port by its own PIR and offered 95% of that in random gaps
     - every strict wait within the ``strict_wait`` bound, plus the wait for
       its own PIR that the model's bucket predicts at the post and the return
       lateness for two returns due
   * - ``shape_table``
     - table 11 reads after reset, a write with the read-only fields set,
       refused rate and burst fields, both ends of the rate range, the open
       setting with small bursts, a bad index
     - open reset entries with 1 MB buckets, read-back as written, result 3
       for each refused field (a zero mantissa counts only with a zero
       exponent), buckets of an open entry at its bursts, result 1 or
       ``pslverr`` for the bad index
   * - ``shape_open_writeback``
     - the table 11 entries of subscriber 1, group 0 and port 0 read after
       reset and written back unchanged, then queue 9 backlogged with 64 B
       packets for 150,000 packets
     - result 0 and the same fields read back, then one dequeue per slot
       (134 Gb/s with the overhead) measured from cycle 240,000 on, where
       even a 1 MB burst at 100 Gb/s would have run out
   * - ``throughput``
     - 200,000 64 B packets offered one every 2 cycles, each to a random queue
       of all 32,768, with every shaper at its open reset entry and a
       262,144 B pool and 64 B per cycle of drain on every port
     - one enqueue and one dequeue every 2 cycles (0.9995 or more) over
       packets 20,000 to 180,000 of each, the dequeue window closed before
       the source stops, no discard
   * - ``one_queue_line_rate``
     - 2,000 64 B packets on queue 9 with dequeue disabled, then dequeue
       enabled and a beat to the same queue every 2 cycles until 20,000
       packets are out
     - one enqueue and one dequeue every 2 cycles (0.9995 or more), both
       counted over the cycles from the 500th to the 18,000th dequeue, no
       discard
   * - ``throughput_shaped``
     - the ``throughput`` run with every subscriber's PIR at 1.25 times its
       share of the offered charges (41.0 Mb/s for 84 B per slot over 4,096
       subscribers) and a 1,500 B burst. Each beat goes to the subscriber of
       the beat before it with a chance of 60% (a random class of it) and to
       a random queue otherwise, and the first 4,000 beats wait with dequeue
       disabled
     - one enqueue and one dequeue every 2 cycles (0.999 or more over the
       window), no discard, no shaper overdrawn, and at least 0.01 PIR
       spends per departure over the window and 0.0025 in each quarter of it
   * - ``shape_sibling_group``
     - ``shape_sibling_change`` one level up: groups 6 and 22 on port 6 with
       group quanta 1:3 and one backlogged subscriber each (48 and 176), group
       6 under a 10 Gb/s PIR with a 1,500 B burst for 20,000 packets, then
       opened
     - the 10 Gb/s within 1%, then bytes 1:3 within 1%. The 1% holds only
       while a sibling's turn at the parent's rate is shorter than PBS / PIR.
       Here the turn is about 1,430 cycles and the burst lasts 480, so this
       setup is a known miss of the rate
   * - ``shape_strict_bulk``
     - subscriber 24 on port 3 (MAC at 32 B per cycle, 32 KB pool) under a
       1 Gb/s PIR with a 1,500 B burst and 1,500 B bulk packets, so every
       bulk packet spends its bucket for about 4,900 cycles, and a strict
       class 7. First, a 64 B strict packet is posted at 97 offsets from −48
       to +144 cycles of the cycle at which the bucket turns positive again,
       twice, while subscribers 25 (9,216 B) and 26 (1,500 B) of the same
       group stay backlogged. Then the subscriber's CIR is opened, so its
       group is the port's only committed one, and group 19 (subscribers 152
       and 153, 64 B) loads the port in the excess tier under a 40 Gb/s PIR.
       The cycles from the refill to the bulk departure are measured over
       eight refills, and a strict packet is posted at every cycle from 64
       before to 8 after the predicted departure, twice
     - every strict wait within one maximum packet at the port rate plus 48
       cycles, counted from the later of the post and the model's refill of
       the bucket plus the return lateness; the port never quiet for more
       than two maximum packets at its rate plus 48 cycles (624 cycles) while
       a strict packet waits; at least eight strict packets of the second
       sweep that left behind the spending bulk packet were taken within the
       8 cycles (a pick to its list apply, four decisions) before the latest
       such take, which is where the strict packet reaches its subscriber
       between the pick and the list apply of the bulk decision

The throughput target with shapers in the path at their open setting is the
``throughput`` test itself, since every shaper is open after reset.
``throughput_shaped`` puts a shaper that spends and refills on every
subscriber in the path. With beats spread evenly, a subscriber at 1.25 times
its share almost never runs its 1,500 B bucket dry, whatever the number of
subscribers, because its fluctuation grows with the square root of its count
and its headroom with the count itself. On this tree an even spread gives 21
spends in the 160,000 departures of the window. The trains of the test keep every share even but empty
buckets all through the window. The offered load equals the decision rate,
so a slot lost before the window is never made up, and the backlog of 4,000
beats lets a scheduler that loses no slot to its shapers carry the load. A
slot-level calculation of an ideal scheduler on the same traffic, kept
outside the tree, lost no slot over 200,000 slots and gave 0.044 to 0.051
spends per departure, against the floor of 0.01.

``make test-shaping`` runs the measurements that do not fit the CI budget on
the same build.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition
   * - ``shape_range_fast``
     - every level, each of 64 B, 9,216 B and mixed 64 to 9,216 B packets,
       1,500 B and 1 MB bursts, at 100 Mb/s, 1, 10 and 100 Gb/s (72 cases)
     - every rate within 1%
   * - ``shape_range_fast_short_tick``
     - ``shape_range_fast`` at ``TICK`` 8
     - every rate within 1%
   * - ``shape_range_slow``
     - every level with 64 B packets and both bursts at 64 kb/s, 1 and 10
       Mb/s, and a subscriber at 10 Mb/s with 9,216 B and with mixed packets
       (20 cases)
     - every rate within 1%
   * - ``shape_mixed_port``
     - every group on port 0, 3,596 subscribers at 10 Mb/s and 500 at 120
       Mb/s, 1,500 B bursts, 64 B packets, all backlogged
     - every subscriber within 1%, at least 99% of the offered load carried,
       and squashes for PIR and stale-head slots each under 2% of the slots
       of the window, with every slot outcome printed per slot
   * - ``shape_committed_refill_full``
     - ``shape_committed_refill`` at the figures of the design review: a group
       at 100 Mb/s, CIR 10 Mb/s for all, PIR 20 Mb/s for the first and 100 Mb/s
       for the others
     - the first subscriber at 10 Mb/s within 1%
   * - ``shape_sibling_change_full``
     - ``shape_sibling_change`` with 1,000,000 shaped packets
     - as ``shape_sibling_change``
   * - ``shape_idle_wrap_full``
     - ``shape_idle_wrap`` with four timestamp wraps of idle time
     - as ``shape_idle_wrap``
   * - ``admit_random``
     - random mix over six admission setups (static limit, dynamic limit,
       WRED, an aware policing meter, a port limit with a blind policing
       meter, a marking meter), 1% malformed beats and a disabled queue, then
       the buffer filled from an unlimited queue, then every descriptor held
       by a port without credit, with slow ports so that releases meet
       arrivals
     - the model's prediction of every outcome, every reason from 1 to 9
       seen, and after the drain one maximum packet admitted on every queue
       with the buffer and each port limited to one maximum packet
   * - ``admit_release_race``
     - a 20,000 B backlog on one queue drained through a 2,000 B credit pool
       while 1,200 arrivals of 1 to 400 B hold the buffer at its limit, to the
       same queue, to another queue of the port and to another port
     - every outcome as the model predicts, drops in each case, and after the
       drain a 1,000 B probe admitted on each queue with the buffer and the
       port limited to 1,000 B
   * - ``admit_boundary``
     - dequeue disabled; static, port, buffer and dynamic limits (alpha 1 and
       1/8) and the WRED minimum and maximum each approached to the byte, then
       several reasons made to apply at once
     - one byte over each limit dropped with its reason, exactly at the limit
       admitted, and the lowest reason given when several apply (1 over 2, 2
       over 3, 3 over 5, 4 over 5, 5 over 6 over 7, 8 over 9)
   * - ``admit_dynamic_limit``
     - two queues of one profile filled in turn with 1,500 B packets until
       both are refused, at alpha 1 and 1/4, buffer 1,000,000 B
     - each queue holds alpha / (1 + 2 alpha) of the buffer within 1%
   * - ``admit_reset``
     - reset under traffic with a static limit, WRED and a policing meter
       active, a beat held on the bus through the reset
     - the held beat taken in the first cycle ``s_axis_tready`` is high and
       admitted under the reset entries, no bytes left counted, and a meter
       written after the reset giving the colors of ``meter_idle_wrap``'s
       train, so its buckets started full
   * - ``admit_throughput``
     - the ``throughput`` run with a meter, a dynamic limit and a WRED profile
       on every queue
     - one enqueue and one dequeue every 2 cycles, no drop
   * - ``meter_accuracy``
     - four meters (color-blind and color-aware, police and mark) at
       ``TICK`` 64, CIR 1,000 and PIR 2,000 B per tick when blind, 800 and
       1,600 when aware, uniform 64 to 9,216 B packets at three to four times
       PIR, the aware meters with 80% green, 15% yellow and 5% red
       precedence, 640,000-cycle window
     - green, yellow and red byte rates within 1% of CIR, PIR − CIR and the
       offered rate less PIR
   * - ``meter_tick``
     - CIR and PIR of 1 B per tick with 1,500 B bursts, drained, then 400
       one-byte probes 23 cycles apart, at ``TICK`` 64 and again at 37
     - every probe's color as the model predicts, which places every tick
       boundary where the specification puts it, before and after the
       ``TICK`` write
   * - ``meter_fraction``
     - CIR 0.3 and PIR 0.6 B per tick, drained, then 3,000 one-byte probes 19
       to 29 cycles apart
     - every color as the model predicts, so no fraction bit of a refill or
       of the refresh sweep is lost
   * - ``meter_idle_wrap``
     - ``TICK`` 1, a blind policing meter with 9,500 and 20,500 B bursts whose
       committed bucket needs 1.4 wraps to refill, drained by a train of 26
       packets that runs each bucket out on a short packet, idle for 3.25
       wraps, then the same train
     - both times 10 green, 12 yellow and 4 red, which a bucket one byte off
       its burst would change
   * - ``wred_fraction``
     - dequeue disabled, three queues held at 20,000, 30,000 and 40,000 B,
       weight 0, 2,000 one-byte probes of each color and queue, interleaved
     - drops of each color and queue within four standard deviations of the
       sum of (A − min) / span over its probes
   * - ``wred_trickle``
     - a burst of forty 1,500 B packets with dequeue disabled, weight 3, the
       queue drained, then twenty 1,500 B packets at 1% of the port rate
     - average above the maximum after the burst, every trickle packet
       admitted

The other top-level tests (``smoke``, ``random``, ``drops``, ``credit``,
``pause_burst``, ``reset_mid_traffic``, ``first_cycle``) run under the same
model, so every check above applies to them as well.

Admission bench
---------------

``make test-admit`` runs ``tu_admit`` with ``tu_meter`` in a build of 64
subscribers (512 queues), 16 meters and 256 descriptors. The bench plays the
tree map and the queue manager's releases, and keeps its own model of the
interface specification: an RFC 2698 meter with unwrapped time and its own tick counter, the byte and
descriptor counts, the average, the LFSR and the reason order. Every
descriptor's reason and color are checked against it. The model applies a
release to the counts seen by a descriptor only when the release came at least
seven cycles before the descriptor's statistics event, which is the rule of
the specification written in the bench's terms. Each case starts from reset.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Pass condition
   * - ``early_reasons``
     - lengths 0, 9,216 and 9,217, queue numbers past the build, a disabled
       queue, a police-mode meter with a 1,500 B peak burst, then 259 beats
       with no release
     - reasons 1 to 4 exactly as many times as the model expects
   * - ``boundaries``
     - static, port and buffer limits filled to the byte and then one byte
       more, the dynamic limit at alpha 1/2, 1 and 2, the WRED maximum with
       weight 0
     - each limit admits its last byte and drops the next one, with its reason
   * - ``reason_order``
     - buffer, port, static, dynamic, WRED and police limits that overlap, 40
       random beats of all colors
     - every reason as the model's first applicable one
   * - ``same_queue_hazards``
     - 1,200 back-to-back beats on two queues of one profile with releases in
       consecutive slots and at gaps of 3 and 6 cycles, then the static limit
       probed at the byte
     - every reason as the model expects, so no release was lost or counted
       twice
   * - ``meter_blind_mark``, ``meter_aware_mark``, ``meter_blind_police``,
       ``meter_aware_police``
     - two queues on one meter, CIR 200 and PIR 250 B per tick at ``TICK``
       8 (80 and 100 Gb/s), 30,000 beats of 64 to 9,216 B, back to back,
       random pre-colors when color-aware
     - every color as the model's, and the green and the green plus yellow
       bytes within 1% of the burst plus the rate × the run time
       (color-blind) or at most 1% above it (color-aware)
   * - ``meter_idle_wrap``
     - a drained meter idle for three timestamp wraps at ``TICK`` 1
     - the next 1,500 B is green, the one after yellow and a 64 B beat red,
       which needs both buckets exactly at their bursts
   * - ``tick_change``
     - a meter under 3,000 beats while ``TICK`` goes from 8 to 3 and then to
       20 cycles in the middle of a tick
     - every color as the model's, whose tick follows the rule of the
       specification
   * - ``wred_fraction``
     - a queue held at about 20, 30 and 40 KB, 3,000 beats of 64 B of random
       color each, released at once
     - every drop as the model's, and the drops within four standard
       deviations plus two of the sum of the nominal probabilities
   * - ``wred_restart``
     - weight 1, a burst of 30 × 1,000 B lifts the average past the maximum,
       the queue drains, then ten 100 B beats one at a time
     - WRED drops in the burst, all ten beats of the trickle admitted, and
       cover point ``c_average_above_max_on_empty``
   * - ``dynamic_share``
     - two queues of one profile at alpha 1 alternating 500 B beats into a
       60,000 B buffer
     - each queue holds 20,000 B within 500 B
   * - ``batch_hold``
     - four beats sent while ``batch_hold`` is high
     - nothing admitted until it falls, then all four
   * - ``meter_table``
     - meter writes with CIR 0, PIR below CIR, bursts of 1,499 B and
       1,048,577 B, CIR one below 64 kb/s and PIR one above 100 Gb/s at
       ``TICK`` 64, then writes at both rate limits
     - result 3 for each bad one, then result 0 and the entry read back
   * - ``random_mix``
     - sixteen queues on two ports with two meters, one disabled queue, every
       limit and WRED color set, 6,000 beats with releases at four rates
     - every reason and color as the model's, and reasons 2, 3 and 5 to 9
       each seen
   * - ``reset_mid_traffic``
     - every table set and traffic running with releases, reset asserted
       300 cycles in, a beat waiting at the intake through initialization
     - the beat taken in the first cycle ``s_axis_tready`` rises and
       admitted, and the threshold, WRED and meter entries read back at
       their reset values

Node scheduler bench
--------------------

``make test-node`` runs ``tu_node_sched`` at 1,024 subscribers, 16 groups and
4 ports (subscriber s in group s / 64, group g on port g mod 4). The bench
plays the class scheduler and the queue manager with a queue of lengths per
class, the port credits with a pool and a drain rate per port, and the
shaper with a bucket model in thousandths of a byte. The model charges PIR
and CIR at the commit, answers each ``DecSend`` with ``spend_valid_i`` in
phase 1 of S6, and sends a ``ShaperPirReturn`` (with the bucket as its bound)
or ``ShaperCirReturn`` when a spent bucket turns positive. Its S5 check is
exact. The bench counts the slot outcomes and checks that every slot
reports one. Activations come one per slot through a pipe of five slots
that stands for the enqueue path, so a slot of intake held by the node
scheduler leaves a gap five slots later. A case can name a filler queue,
whose activation is repeated in every slot without a real one.
``+CASE=<name>`` runs one case.

A second build of the bench has 32 subscribers, 2 groups and 16 ports, as
the layout build, so that ports 2 to 15 have no group after reset. It runs
only the cases written for that size, marked below. Both builds start from
random initial state on a fixed seed (``NODE_STATE_SEED`` in
``dv/unit/node/node.mk``), so a list word that the initialization sweep
missed reads as garbage rather than zero.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Pass condition
   * - ``minimum_quantum_config``
     - node quanta one below and at 9,216 B plus overhead, a bad index, map
       reads
     - result 3, 0 and 1 as expected, reset values read back
   * - ``random_traffic``
     - 4,000 packets of 64 to 1,500 B on 64 subscribers with strict classes,
       a strict node, PIR- and CIR-limited subscribers, credit-limited ports
       and a pausing class
     - every queue drained, with every engine assertion on
   * - ``drr_one_to_three``, ``drr_minimum_quantum``,
       ``drr_mixed_credit_squash``
     - two backlogged siblings with quanta 1:3, 9,216 B or mixed packets,
       the last on a port short of credit
     - byte share 1:3 within 1%
   * - ``single_packet_debt``
     - single 9,216 B packets one at a time against a backlogged 64 B
       sibling at the minimum quantum
     - 50% within 1%
   * - ``map_lookup``, ``class_index_bound``, ``remap_refused``,
       ``table_check``
     - map lookups beside activations, a class write past the last queue,
       map writes of busy nodes, checks of map and node entries
     - answers held, no strict class set, result 2 while busy, checks
       answered as writes with nothing changed
   * - ``group_wheel``, ``group_cir_tiers``, ``group_pir_return_excess``
     - group spend and return events on the insertion channel
     - no service while waiting, tiers and shares after each return
   * - ``parked_pair``, ``release_race``, ``paused_strict``
     - paused classes with parked subscribers, releases and new work
     - parked state, drains and strict service as specified
   * - ``credit_hold``, ``strict_behind_squash``, ``port_tiers``
     - ports short of credit with strict arrivals, ports in each PIR and CIR
       state
     - holds end as specified, strict packets within 24 cycles, S1 order
   * - ``wheel_returns``, ``cir_return``, ``resume_next``, ``resume_share``,
       ``quantum_lowered``
     - PIR- and CIR-limited subscribers beside DRR siblings
     - shares within 1%, a returning subscriber within 8 sibling packets,
       at least 99% of the CIR in the middle of a 500-entry excess list
   * - ``reset_in_traffic``, ``batch_hold``
     - reset under traffic and batch hold
     - no decision during reset or the hold, traffic after it
   * - ``batch_hold_return``
     - the only backlogged subscriber of a group on the wheel, a batch hold,
       a check of the group's map entry, the subscriber's return falling
       due, then the write of the entry
     - the return waits for the end of the hold, the write is taken as its
       check was, and the subscriber is served on its new port
   * - ``strict_return_arrival``
     - a subscriber with strict work spends its PIR and comes back
     - one strict arrival for its port at the return
   * - ``bound_skip``
     - 64 PIR-limited subscribers of one group, then 16 PIR-limited groups
       of one port, 64 B packets summed to 93% of the slot rate
     - at least 99% of the summed PIR carried at both levels, PIR squashes
       and stale-head slots each under 2% of slots
   * - ``spend_every_decision``
     - 256 PIR-limited subscribers in the four groups of one port, 64 B
       packets summed to 75% of the slot rate, so every decision spends its
       subscriber
     - at least 99% carried, PIR squashes and stale-head slots each under
       2% of slots
   * - ``spend_cir_and_pir``
     - the same port with CIR equal to PIR, so every return is a CIR return
       followed by a PIR return
     - at least 99% carried, PIR squashes and stale-head slots each under
       2% of slots
   * - ``spend_small_groups``
     - 16 groups of two PIR-limited subscribers on one port, 64 B packets
       summed to 72% of the slot rate, so a pick often takes the last work
       of its group
     - at least 99% carried, PIR squashes and stale-head slots each under
       2% of slots
   * - ``spend_mixed_groups``
     - 16 groups of eight subscribers on one port, one in eight at twelve
       times the rate of the others, CIR equal to PIR, 1,500 B bursts and
       64 B packets summed to 71% of the slot rate
     - at least 99% carried, PIR squashes and stale-head slots each under
       2% of slots
   * - ``excess_behind_committed``
     - one committed subscriber of port 0 at 30% of the slot rate with CIR
       equal to PIR, beside 32 subscribers of another group of the port
       whose CIR is spent for good, at 55% of the slot rate in sum
     - each set at 99% of its summed PIR or more
   * - ``excess_shared_group``
     - the same load with the committed subscriber and the 32 excess
       subscribers in one group
     - each set at 99% of its summed PIR or more
   * - ``excess_shared_spent_group``
     - the same shared group with its own CIR spent for good, so it serves
       from the port's excess list and takes its committed subscriber first
     - each set at 99% of its summed PIR or more
   * - ``excess_behind_sparse``
     - the load of ``excess_behind_committed`` with the committed subscriber
       unshaped, its CIR never spent, and one 64 B packet every 7 cycles
       (29% of the slot rate), so most of its decisions drain its tier
       without a last packet
     - the committed subscriber at 99% of its offered bytes or more, the
       excess set at 99% of its summed PIR or more
   * - ``strict_after_last_pick``
     - a strict packet for a subscriber between its last-packet pick and
       its list apply, four times, beside eight unshaped siblings
     - at least 1,350 packets in each of the next 1,500 slots, and the
       strict packet sent after the return
   * - ``stale_head_twice``
     - a spent subscriber at the head of its list squashed for PIR with two
       live subscribers behind it
     - the two send in at least 280 of 300 slots, stale-head slots under 2%,
       everything drained after the return
   * - ``group_spend_at_apply``
     - a PIR-limited group at 2 B per cycle, slow enough that its last packet
       spends it, beside an unshaped group on one port
     - the group within 1% of its PIR, more than 100 wheel turns, at least
       95% of slots sending
   * - ``group_resume_next``
     - a PIR-limited group returning beside a sibling group with a long
       turn
     - served within 9 sibling packets of each return
   * - ``group_resume_share``
     - groups 1 and 5 of port 1 with quanta 1:3 and one subscriber each,
       1,500 B packets, the port at 40 B per cycle, group 1 with CIR equal
       to PIR at twice its share
     - 1:3 within 1% over 150,000 slots, more than 1,000 wheel turns
   * - ``group_drr_order``
     - groups 1 and 5 of port 1 with quanta 1:3, unshaped, one subscriber
       each that never runs dry, 1,500 B packets, the port unlimited
     - every turn of a group, read from the commit order over 40,000 slots,
       within five packets of its quantum, at least 100 turns of each, and
       1:3 within 1%
   * - ``spent_map_write``
     - a subscriber with nothing queued and a group with one subscriber
       queued, each spent and waiting on the wheel, moved to another group
       and port
     - both writes taken, no service while waiting, and the packets after
       the return leave through the new parent's port
   * - ``spent_map_same_cycle``
     - the return of a waiting subscriber, then of a waiting group, offered
       on each of nine cycles from the map write's request and in the cycle
       of its commit
     - subscriber writes taken, group writes taken or refused as the return
       came after or before them, and service under the parent the answer
       gives
   * - ``spent_map_batch``
     - a batch hold, checks of a waiting subscriber's map entry and of its
       new group's map entry, the return falling due, then both writes
     - checks and writes taken, the return held to the end of the hold,
       service on the new port
   * - ``spent_map_stale_entry``
     - a subscriber moved to the excess tier and back, so a stale excess
       entry stays behind a sibling that a committed subscriber keeps out of
       service, then spent and idle
     - the map write refused while the entry stands and taken once it is
       popped, with the subscriber still waiting
   * - ``parked_group_move``
     - a group spent and waiting while a subscriber of its port is parked
     - the group write refused until the pause falls, then taken, and the
       group served on its new port
   * - ``group_move_empty_port`` (second build)
     - group 0 moved in turn to each of ports 2 to 15, none of which has had
       a group since reset, with 20 packets of 100 B of its subscribers
       after each move
     - every move taken, and all 20 packets of each round sent on the new
       port, with the list read assertions on
   * - ``returns_behind_activations``
     - a filler activation in every slot while 16 PIR-limited subscribers
       spend and return at a fifth of the slot rate
     - every offered event taken within 8 cycles, no two intake holds within
       four slots, at most six activations waiting, at least 99% of the
       summed PIR carried
   * - ``strict_behind_returns``
     - 200 strict packets of an idle subscriber, with a filler activation in
       every slot, first without returns and then with an event offered in
       every slot
     - the worst enqueue-to-commit time grows by at most 6 cycles (one
       forced event and one held intake slot)
   * - ``strict_write_backlogged``
     - ten 1,500 B packets of a bulk class made strict beside bulk work of
       its own subscriber and of a sibling, then 30 packets of 500 B of a
       strict class made bulk, on a subscriber without bulk work
     - the first class sent within 40 slots of the write, the second within
       400
   * - ``strict_write_parked``, ``strict_clear_parked``,
       ``strict_write_paused_active``
     - eight 1,500 B packets of a paused class whose strict bit is written
       while its subscriber is parked, or active in class 0, and a release
       100 slots later
     - no paused packet sent, all eight sent within 40 slots of the release
       (400 when the class became bulk), and the subscriber neither parked
       nor on the pause list afterwards
   * - ``pause_added_class``
     - four 1,500 B packets of paused class 2 park their subscriber, then
       four of class 3, also paused, with class 4 paused beside them, and
       class 3 released alone
     - class 3 sent within 400 slots of its release and class 2 not, then
       class 2 sent within 400 slots of the release of classes 2 and 4
   * - ``class_write_pair_flood``
     - a filler activation in every slot and an event offered in every
       slot, then two class writes in consecutive commands that make two
       backlogged bulk classes strict, and two more that make two backlogged
       strict classes bulk
     - each write taken within 16 cycles of the class scheduler's write, no
       op overwritten (``a_one_table_at_a_time``), no two intake holds
       within four slots, the classes made strict sent within 80 slots and
       those made bulk within 600
   * - ``map_write_behind_activations``
     - the same flood, with ten subscriber-map writes each sent just after
       the first activation of its subscriber reached the node scheduler
     - every write refused with result 2

Statistics and configuration benches
------------------------------------

Two small benches check the counter pipeline and the shadow batch on their
own, against models written from the interface specification and the
microarchitecture. They run under ``make test-stats`` and ``make test-cfg``.

The statistics bench drives ``tu_stats`` at 8 queues, where nearly every
event meets another one on its row while it is in flight, and at 1,024
queues. Its model applies the events of a cycle and then a pending counter
command if that command's RAM, or for a reason counter the flops, have no
event in that cycle, which is the order the microarchitecture gives.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Pass condition
   * - ``initial_zero``
     - every counter read after reset
     - all zero
   * - ``one_queue``
     - enqueue, drop and dequeue events on one queue in every slot, with
       reads, reads with clear and writes in between
     - every answer and every counter at the end equal to the model
   * - ``random``
     - events at 60 to 70% of slots on four queues, then on all, drops with
       bad queue numbers, commands with bad indices
     - as above, and bad indices answered with result 1
   * - ``carries``
     - counters written just under a carry of bit 31 or bit 63, lengths of
       0xFFFF and random
     - as above, with the carries and the wrap at 2^64
   * - ``reset_mid_traffic``
     - reset under traffic, then an event and a command in the first cycle
       after initialization
     - every counter zero after reset, then as above

The configuration bench gains these batch cases. Its table responder stands
for the units. It answers a check with the status the case gives the entry,
refuses a class check with a quantum out of range as the class unit does, and
refuses a write after its check only where the case says so. The bench builds
``tu_cfg`` with ``LateRefusalFatal`` clear, so that such a refusal is a case
and not an assertion failure.
``Vtb_cfg +CASE=<name>`` (``make test-cfg CFG_CASE=<name>``) runs one case
after a reset.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Pass condition
   * - ``batch_commit``
     - a batch of eight stages over tables 0 to 6 and 11 with two for one
       class, batches of every size over tables 0 to 6 and 8 to 11, 40
       batches with random check refusals and writes refused after their
       checks
     - a check of every entry in order up to the first refusal, then the
       writes in staging order with the class reciprocal up to the first
       refused one, all under one hold pulse and no earlier than 32 cycles
       after it rises; ``BATCH_STATUS`` result, failing entry, code and
       entries not written as specified
   * - ``batch_refusal_positions``
     - a full batch with an entry of each of the eleven tables refused by its
       check at each of the eight positions (a class quantum out of range for
       table 1)
     - result 1 naming that entry and its code, no write sent
   * - ``batch_late_refusal``
     - a group-map write refused after its check as the first write, and
       two group-map writes refused behind a taken subscriber-map write
     - result 1 with one write sent, then result 2 naming entry 1 with two
       writes sent and entries 1 to 3 marked not written
   * - ``batch_stage_replace``
     - two stages each of one shaper entry and one class entry (the second
       class stage with a quantum of 63, the third in range), then eight
       stages and a repeat of one of them
     - two entries staged, only the later values checked and written, and
       the ninth stage refused with ``pslverr_o``
   * - ``batch_errors``
     - empty commit, both command bits, a ninth stage, stages of counter
       tables, of table 7, without the write bit or with a bad index, batch
       commands, ``TICK`` and ``OVERHEAD`` writes while a command or a commit
       runs
     - ``pslverr_o`` and no change in every case, discard empties the batch,
       a ``CONTROL`` write during a commit taken
   * - ``batch_init_wait``
     - commit before initialization ends
     - no hold and no request until it ends, then the batch is written
   * - ``batch_reset``
     - reset with entries staged and in each step of a commit
     - hold low and every register at its reset value

Shaper unit bench
-----------------

``make test-shaper`` runs ``dv/unit/shaper/tb_shaper.sv`` against
``tu_shaper`` at 64 subscribers, 8 groups and 4 ports (subscriber s is in group
s mod 8, group g on port g mod 4). ``CASE=<name>`` runs one case. The bench
plays the node scheduler: it issues one S3 request per slot for the next
subscriber that is not waiting, sends the check in S5, squashes on a low ok
bit (and at random for credit, killing the younger decision through the
failing node), commits in S6 and takes events with a random ready. It parks
a node when its spend result or its own check says so, and lists it again
at its return.

An exact bucket model in the bench, in 2^-32 B with unwrapped steps, is
written from the Shaping section of the interface specification and charged
at the step of every check. The bench checks, in every case:

- every check bit of subscriber, group and port against the model bucket at
  the step of the check, after every older charge (decisions through a node
  under a table command are left out, because they are held),
- every ``spend_o`` against the model after the charge,
- every return no earlier than the model's due step and within
  24 + 2 × n cycles of it plus the stated allowances (slots with an event
  not taken, table commands, one refresh per 128 cycles, and W after a
  table write of the node, 24,600 cycles at subscriber level and 3,100 at
  group level, with 131,100 more for a write under ``batch_hold`` counted
  from its end). The counts behind the allowances are
  kept for 2^20 steps, and a return due longer ago than that fails,
- every table read against the model at the step three cycles before the
  answer.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Pass condition
   * - ``open_reset``
     - reads of reset entries, each written back and read again, then 64 to
       9,216 B decisions in every slot
     - open rates and 1 MB bursts read back, the same entry after the write,
       no squash and no wait
   * - ``refused_values``
     - bursts of 1,499 B and 1 MB + 1, unnormalized mantissas, the old reset
       rate, 110 Gb/s, 60 kb/s, a bad index, then check-only writes
     - result 3 (or 1 for the index), check-only writes answer 3, 0 and 1 and
       leave the entry unchanged
   * - ``random_traffic``
     - ``TICK`` 8, random CIR (half of PIR) and PIR from 10 Mb/s to 10 Gb/s
       and bursts from 1,500 to 20,000 B on every subscriber and group, 64 to
       2,000 B packets, 5% credit squashes, 10% idle slots, events taken 70%
       of the time, a table read and a rate change of a recently picked
       subscriber every 10,000 cycles
     - every check, spend and return
   * - ``exact_check``
     - ``TICK`` 37, four subscribers of one shaped group and port with bursts
       near one packet, 64 to 1,500 B packets, 3% credit squashes, table reads
       of the same nodes every 2,000 cycles
     - every check equal to the model, at least one refusal
   * - ``fine_refill``
     - ``TICK`` 8, 37 and 64, one subscriber at 100 Gb/s with a 1,500 B burst
       and 64 B, 9,216 B or mixed (64, 500, 1,500, 9,216 B) packets
     - within 1% of 100 Gb/s, every return after a wait of at most 8 steps
       within 32 cycles of its due step
   * - ``tick_change``
     - a 2 Gb/s subscriber written at ``TICK`` 64, ``TICK`` set to 8, the rate
       written again, then ``TICK`` set to 16 with the rate written in the
       next cycle, while the new S is being divided
     - within 1% of 2 Gb/s in each of the four windows
   * - ``spend_both``
     - one 9,216 B packet spends both buckets of a subscriber with 1,500 B
       bursts, first with CIR 2 Gb/s above PIR 1 Gb/s, then with CIR 1 Gb/s
       below PIR 1.2 Gb/s
     - the node in excess after the charge, a CIR return within the bound in
       both orders
   * - ``full_wheel``
     - every subscriber at 1 Gb/s with a 1,500 B PBS charged one 9,216 B
       packet within 16 steps
     - all 64 wait at once, every return within the bound
   * - ``wheel_order``
     - eight subscribers at 80 Gb/s down to 625 Mb/s spent together, waits
       from a few steps to past the horizon
     - returns in due order, within the bound
   * - ``wheel_reads``
     - one subscriber at CIR and PIR 2 Gb/s with 1,500 B bursts spends both
       buckets 24 times and is read back to back while it waits
     - every return within the bound, every read equal to the model
   * - ``refresh_meets_wheel``
     - every group at 1 Gb/s with a 1,500 B PBS under traffic for 20,000
       cycles while the refresh sweep passes
     - every return within the bound
   * - ``cir_return_squash``
     - one subscriber in the excess tier meets a single decision squashed for
       credit at 16 offsets from 12 cycles before to 3 cycles after the step at
       which its CIR bucket turns positive
     - every CIR return within the bound
   * - ``event_queue_full``
     - 48 subscribers at 10 Gb/s with an open CIR and a 1,500 B PBS, each
       charged one 9,216 B packet, while the bench takes no event for 20,000
       cycles and keeps sending through the 16 open subscribers, then takes
       every event
     - the subscriber event FIFO above 24 entries (28 is its bound), at
       least 5,000 checks compared and one refresh per 128 cycles while no
       event is taken, every return within the bound afterwards
   * - ``rate_decades``
     - ``TICK`` 8, 100 Gb/s, 10 Gb/s, 1 Gb/s, 100 Mb/s and 10 Mb/s PIR with
       1,500 B bursts, 64 B packets, backlogged for 600,000 cycles
     - bytes sent plus the change of the model's bucket over the window,
       within 1% of the requested rate
   * - ``rate_change``
     - a backlogged subscriber moved from 50 to 20 Mb/s, and a 64 kb/s
       subscriber on the wheel raised to 10 Gb/s
     - 20 Mb/s within 1% after the change, the waiting subscriber back within
       24,800 cycles of the write (W of the subscriber level and 200)
   * - ``timestamp_wrap``
     - a 1 Mb/s subscriber spent and then idle for three wraps of the 20-bit
       step count (25 million cycles)
     - read-back equal to the model (a full bucket), then exactly 18 packets
       of 64 B (the 1,500 B burst) before the next spend
   * - ``rewrite_short_wait``
     - a 1 Gb/s subscriber with a 1,500 B PBS waits about 3,100 steps after a
       9,216 B packet and is rewritten with its own rate, 24 times, with the
       write swept over the last 60 cycles before the due step, so that it
       finds the record on the wheel, being moved or in the short-wait list
     - every return within the bound, and the wheel's assertion that it is
       sent an expiry only for a record on it
   * - ``not_positive_visits``
     - 24 subscribers with a 10 Gb/s CIR and an open PIR each charged once,
       with the length that makes its CIR record due at one step D, and once
       more, so that all 24 visits at D find the CIR bucket not positive,
       then a subscriber at 10 Gb/s PIR charged so that it is due at D + 1
     - the PIR return due at D + 1 within the bound, in which the 24 visits
       are not returns
   * - ``stale_reads``
     - a subscriber at 10 Gb/s PIR with a 1,500 B PBS spent 16 times, by
       64 B packets (short waits) and 9,216 B packets (waits on the wheel)
       in turn, and read at S3 in every slot from its spend to its return by
       picks that the bench drops before S5
     - every return within the bound, and ``pir_visit_not_dropped``
   * - ``rewrite_then_send``
     - a subscriber at 1 Gb/s PIR spent by 64 B or 9,216 B packets and
       written open 0 to 112 cycles after its spend, then sent in every other
       slot beside a 10 Gb/s subscriber that spends and waits, 8 times
     - the written node back within W, the other node within the bound, and
       ``pir_visit_not_dropped`` and ``pir_record_only_while_waiting``
   * - ``cir_pir_same_step``
     - 24 subscribers with a 2 Gb/s CIR and a 1,500 B CBS, a 1 Gb/s PIR and
       a 3,000 B PBS, each charged 2,500 B and then 2,000 B six steps later,
       so that both buckets turn positive at one step, and an idle
       subscriber in excess with its CIR record due one step after the last
       of them
     - every return within its bound, with a CIR return made in the entry
       of a PIR return counted in n, and ``cir_record_only_in_excess``
   * - ``cir_rewrite_open``
     - a subscriber with a 1 Gb/s CIR (or PIR) and a 1,500 B burst spent by
       a 9,216 B packet, so that its record waits on the wheel, then written
       with both rates open 100 to 359 cycles later, 8 times
     - the node back within W of the write and
       ``cir_record_only_in_excess``, which fails on the RTL before the
       change
   * - ``batch_crowded_walk``
     - 64 subscribers at PIR 1 Gb/s with a 1,500 B PBS, each spent by a
       9,216 B packet, while the bench takes no event, so the event FIFO
       and the short-wait list fill while the walk offers moves. One single write of
       a waiting node queues its walks, then three more waiting nodes are
       written at 10 Gb/s under ``batch_hold``
     - every write answered, each write under the hold within 104 cycles,
       and every return within its bound once events are taken, with the
       batch entries allowed W of a batch entry from the end of the hold

A PIR return is checked against 24 + 2 × n cycles after its due step, with
the allowances of the interface, and a CIR return against 24 + 2 × (n + p +
e). The CIR bound is not checked for a node that sent a packet from its due
step on, which the interface leaves unbounded.

``make test-shaper-rates`` runs ``rate_decades`` with the 64 subscribers at
1 Mb/s and 64 kb/s in turn, for 120 million cycles (about 28 packets at
64 kb/s). It is outside CI because it takes about 16 minutes on one core.

The rate measure credits the change of the bucket over the window, so a
window of a few packets is enough at low rates. What it measures is the rate
quantization and any refill lost at the burst cap, which is where a late
return would show.

Wheel bench
-----------

``make test-wheel`` runs ``dv/unit/wheel/tb_wheel.sv`` against
``tu_shaper_wheel`` at the subscriber size (8,192 records, 4,096 slots) with a
fixed seed. ``CASE=<name>`` runs one case. The bench plays the arm, the
short-wait list and the table commands of the level. Its list holds 32
records and visits the first due record once per visit gap. In the
closed-loop cases a visited record is pushed again 10 cycles later with a new
wait. Expiries are sent only while ``busy_o`` is low and only for records
on the wheel, because the level gives the arm and the list their own.
``batch_expiry`` sends them as a batch does, as soon as ``expiry_ready_o``
is high.

The model keeps the place and the unwrapped due step of every record. At
every move it checks that:

- the record is on the wheel and ``move_due_o`` is its due step, the step of
  an expiry included, or the current step for a record already overdue,
- the record is moved no earlier than the slot before its due slot,
- no record pushed ahead of the scanner is moved while an earlier slot still
  holds one.

After each case the wheel is drained, and every record must have been moved
with no move offered on the empty wheel. The wheel's own assertions (one
record per wait, walks only from the record's own slot, no slot passed with
records left, the lag and lateness bounds) run in every case.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Passes when
   * - ``mixed_port``
     - 3,596 records waiting 3,300 to 3,420 steps and 500 waiting 270 to
       290, pushed every 2 cycles and again after each visit, a visit in
       every cycle
     - every record reaches the list before its due step
   * - ``far_all``
     - 8,000 records due 17,000 to 57,000 steps ahead pushed back to back,
       then 192 records due just after the 250 slots that hold the far
       records
     - every record moved within 808 cycles of the start of its due slot
       (the lag bound plus one step)
   * - ``same_slot``
     - 300 back-to-back pushes with one due step, eight runs of 40 pushes
       into the scanner's own slot while it detaches, and 400 arm pushes
       into a slot while the scanner re-pushes 500 far records into it
     - the model checks
   * - ``expiry_walk``
     - an expiry every 64 to 100 cycles, 80% of them for records due in the
       next two slots, runs of up to 24 back-to-back pushes, 40% of the
       cycles without room in the list
     - every expired record moved with its new due step
   * - ``wrap``
     - the 20-bit step count wraps under 3,000 closed-loop records and 100
       far records
     - the model checks
   * - ``reset_mid``
     - three resets of 2 to 4 cycles in mid-traffic, each followed by a push
       in the first cycle after it
     - no record pushed before a reset is moved after it
   * - ``full_list``
     - 3,000 records waiting 0 to 12 steps and 1,000 waiting 13 to 400,
       pushed back to back, a visit every 8 cycles
     - the model checks
   * - ``arm_runs``
     - 6,000 far records, then 2,192 closed-loop records pushed back to back
       while the scanner walks the far ones
     - the model checks
   * - ``random``
     - three quarters of the records with waits of 8 to 40,000 steps, an
       expiry every 200 cycles, a visit every 2 cycles
     - the model checks
   * - ``short_list_order``
     - ``tu_shaper_short`` alone with 32 entries, 20 records due at step D in
       entries 0 to 9 and 20 to 29 and 10 due at D + 1 in entries 10 to 19,
       one taken every other cycle
     - no record taken ahead of a ready record due earlier, all 30 taken
   * - ``short_overdue``
     - ``tu_shaper_short`` alone, a ready record not taken while the step
       count moves on by 2^19 + 1,000 steps, then a push due 2^19 + 500
       steps ago and one due 3 steps ahead
     - the first two offered at once, the third only at its due step
   * - ``full_list_ahead``
     - ``tu_shaper_returns``, X due at D on the wheel while the arm fills the
       list with 32 records due at D + 1 to D + 3
     - every record taken within 2 + 2 × k cycles of its due step
   * - ``walk_behind_held``
     - 28 records due at D − 1, then X due at D armed first and 28 records
       due at D + 3 after it into slot d
     - as above
   * - ``arm_into_full_list``
     - the arm fills the list with 32 records due 7 steps ahead and then
       pushes one due a step ahead
     - as above
   * - ``arm_run_moves``
     - eight records due at D on the wheel, and 40 arm pushes due at D + 3 in
       consecutive cycles from 6 cycles before the scanner takes their slot
     - as above
   * - ``pir_over_cir``
     - the list full of 32 ready CIR records that are not taken, then a PIR
       record armed with a one-step wait
     - the PIR record within 2 + 2 × k cycles of its due step with k
       counting only PIR records, every CIR record taken in the end
   * - ``crowded_rewrite``
     - the PIR records of all 4,096 nodes due in one slot and their CIR
       records in a slot 150 slots later, pushed so that the CIR record of
       node 0 is the last of its list, a visit in every cycle. That record is
       expired while the scanner walks the first slot
     - the record moved within 3 × 8,192 + 32 cycles of the expiry (W less
       the return path)
   * - ``long_stall``
     - 3,000 records due over 200 slots, then no record taken for
       2^19 + 2^15 steps (4,456,448 cycles) with about 450 arm pushes of
       waits up to 16,000 steps meanwhile, then a visit every 2 cycles, and
       after the scanner has caught up 600 closed-loop records
     - the records due before the stall moved within 2 cycles each, 3 per
       slot and the 808-cycle lag bound after it, every record moved, and
       the 600 later records each within 808 cycles of their due slot
   * - ``batch_expiry``
     - 2,000 records due together hold the walk on a full list, and both
       records of eight nodes in eight far slots are expired one after
       another as a batch does, so the walks of six are dropped
     - every expiry taken within 8 cycles, and every expired record moved
       with its new due step within one revolution and the lag bound of the
       list taking records again

The cases from ``full_list_ahead`` to ``pir_over_cir`` drive
``tu_shaper_returns`` (the arm, the list and the wheel) with records that
the arm is told are due at once, so their stamp is the due step. The bench
takes a ready record in every odd cycle, as the level's service slots do,
while the step count changes in even cycles. k counts the records due no
later than the record's own due step that were taken after that step
began, which is the interface's n. Each of these five cases and
``short_overdue`` fails on the RTL before the short-wait list change.

Port bench
----------

``make test-port`` runs ``dv/unit/port/tb_port.sv`` against ``tu_port`` at
product size with a fixed seed, and ``CASE=<name>`` runs one case after a
reset. A cycle model of the credits, holds, pause register, port table and
output bus follows the pins. Before every clock edge the bench compares
``credit_ok_o`` with the model's check of the port and length that were on
``credit_check_i`` in the last phase 0, against the credit as it stood in
that cycle. It also compares every ``port_ready_o``, ``pause_o``,
``credit_overflow_o`` and any table answer with the model, and every beat on
the output bus with the descriptor it expects, which must leave within 3
cycles.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Pass condition
   * - ``reset_values``
     - a read of every port entry after reset and of two indices past the
       last port
     - reset entries, result 1 for the bad indices
   * - ``credit_random``
     - returns in 60% of cycles, charges of covered lengths in 70% of phase 1
       cycles
     - every output equal to the model
   * - ``credit_saturation``
     - one port filled to the 20-bit maximum, a charge in the cycle of a
       saturating return, a return and a charge of one port in one cycle
     - the saturated credit less the charge, and the overflow flag
   * - ``credit_edges``
     - two rounds of 16 credit values from 0 to 2^20 − 1, one per port, each
       checked against the lengths one below and one above it, its own low
       14 bits with each bit flipped, 0, 1, 9,216 and 16,383, each length
       driven in phase 0 and its result read in phase 1
     - ``credit_ok_o`` equal to the model for every pair
   * - ``credit_hold``
     - holds ended by credit, by a pause of the held class with its enable
       on and off, by a strict arrival, and a hold with a strict arrival in
       the same cycle
     - ``port_ready_o`` low exactly while the model holds the port
   * - ``hold_random``
     - random holds, returns, charges, pauses and strict arrivals
     - every output equal to the model
   * - ``pause_masking``
     - pause inputs toggled in 40% of cycles, port-table writes in 20%
     - ``pause_o`` sampled at the slot boundary and masked by the enables
   * - ``port_table``
     - port enable cleared and set, reads, bad indices and a write to another
       table
     - a disabled port never ready, no answer for the other table
   * - ``output_merge``
     - dequeues and discards in every slot, in the same and in opposite
       phases, then in half the slots
     - every descriptor out once, oldest first, at least 1,000 beats
   * - ``random_mix``
     - all of the above at once for 20,000 cycles
     - every output equal to the model
   * - ``reset_in_traffic``
     - four resets under traffic, with traffic in the first cycle after each
     - every output equal to the model, nothing out during reset

Formal proofs
-------------

``make formal-qm``, ``make formal-node``, ``make formal-fifo`` and
``make formal-batch`` run SymbiYosys in CI, and ``make formal-qm-long`` runs
the queue-manager proof at 16 descriptors outside it, because that proof
takes about half an hour. Each property is
written twice in the assertion section of its module or harness: as an
immediate assertion under ``FORMAL`` for the proof, and as concurrent SVA for
Verilator.

The queue-manager harness (``dv/formal/qm/qm_formal_tb.sv``) drives
``tu_qm`` with 4 classes of one subscriber and the product field widths
(``TuFormalCfg``), at the 16 descriptors of the requirements and, as a
smaller proof of the same properties, at 4. It plays the class and node
schedulers within the slot contract of the microarchitecture. It enqueues in
phase 0 while a descriptor is free, takes S4 decisions from ``row_o`` with the
overlay of the two pops in flight, squashes at S5 (which also kills S4),
kills S4 alone, and commits at S6. Every choice is a free input within those
rules, and so are the handle, length and color of each enqueue. The RAMs are
the behavioral models of ``dv/formal/qm/formal_rams.sv``.

Ghost state in ``tu_qm`` records, for every descriptor, the queue it was
enqueued to, its sequence number in that queue and its contents, and counts
the enqueues and sends of every queue. A descriptor's position is its
sequence number less the sends of its queue. These properties are checked:

.. list-table::
   :header-rows: 1

   * - Property
     - Module
     - Meaning
   * - ``send_oldest_first``, ``send_true_head``
     - ``tu_qm``
     - every send pops position 0 of its queue
   * - ``dequeue_of_send``, ``dequeue_when_sent``
     - ``tu_qm``, harness
     - the dequeue follows the send by one cycle and carries the queue,
       handle, length and color enqueued with that descriptor
   * - ``free_or_owned``, ``free_and_owned_total``, ``free_pointers_distinct``
     - ``tu_qm``, ``tu_qm_free``
     - every descriptor is held once by the free list or owned by one queue
   * - ``enq_pointer_unowned``, ``enq_has_pointer``, ``no_underflow``,
       ``no_overflow``
     - ``tu_qm``, ``tu_qm_free``
     - an enqueue takes a free pointer, and the free list never under- or
       overflows
   * - ``list_counts``, ``list_head_first``, ``list_tail_last``,
       ``list_links``, ``list_positions``, ``list_positions_distinct``,
       ``owned_equals_counts``
     - ``tu_qm``
     - each count equals the enqueues less the sends of its queue, the head
       and tail hold the first and last positions, every owned descriptor
       short of the tail links to the next position with its length, and
       owned descriptors fill the positions exactly
   * - ``descriptor_contents_kept``, ``descriptor_read_current``
     - ``tu_qm``
     - an owned descriptor keeps its enqueued contents, and the read of a
       send returns them
   * - ``row_copies_current``, ``row_reads_current``, ``send_new_head``,
       ``commit_has_copy``
     - ``tu_qm``
     - the S4 to S6 copies, the forwarded row reads and the link record keep
       the apply exact
   * - ``backlog_after_apply``, ``activation_when_empty``
     - ``tu_qm``
     - the backlog answer and the activation agree with the counts
   * - ``window_matches``, ``spares_filled``, ``spare_in_range``
     - ``tu_qm_free``
     - RAM window and spare refill of the free list
   * - ``first_decision_held``, ``second_decision_held``,
       ``pipeline_matches``, ``in_use_matches``, ``row_counts_match``
     - harness
     - the two pops in flight name positions 0 and 1 of their queues with
       the right links, and the harness counts agree with the design

The free list is also proved alone at 16 descriptors
(``dv/formal/qm/free_formal_tb.sv``). That harness drives ``tu_qm_free``
with a free set of owners: a pop hands its pointer to an owner in phase 1, as
an enqueue does, and an owner gives back any pointer it holds in phase 0, as a
send does. ``pop_pointer_unowned`` and ``pointers_held_once`` check what
``enq_pointer_unowned``, ``free_or_owned`` and ``free_and_owned_total`` check
in ``tu_qm``, together with the list's own assertions. The proofs map the RAM
models to registers (``memory_map``), which took the proof at 4 descriptors
from 156 s to about 50 s.

The checks in ``tu_qm`` and ``tu_qm_free`` are built at 64 descriptors or
fewer, so they run in the proof and unit builds of ``make test-qm``. The
harness properties run under Verilator in ``make formal-qm`` with random
choices (``dv/formal/qm/qm_formal_sim.sv``, 400,000 cycles, alternating fill
and drain periods of 400 cycles), which must see the lists full and a send
whose successor came from the link record.

The list-engine harness (``dv/formal/node/node_formal_tb.sv``) drives
``tu_node_list`` as the subscriber level uses it (shared committed and
excess listings, four slots from the pick to the list apply) with 2 parents,
4 children and a child-to-parent map chosen freely at reset. It plays the
rest of the node scheduler within the contract of the node-scheduler section
of the microarchitecture:

- one pick per slot by the pick rules, with the bound compares left free,
  and a held or stale pop only where ``pick_pop_allowed_o`` and
  ``pick_clear_room_o`` allow it;
- a squash at S5 of a send for its child's PIR (with the wheel set), for its
  parent or for its port, which kills the younger decisions through that
  node, and a list apply of every other decision with free class and shaper
  results;
- one insertion per slot: an activation or drain, a PIR return, a CIR return
  alone or paired with a PIR return, or a node table write. A PIR return
  comes only for a child that the harness put on the wheel and never while a
  send of that child is in flight.

The proof also holds a CIR return back while a decision of that child from
the excess list is in flight, because of the known failure of that case
(Known issues). The engine's own assertions are concurrent SVA, which
``read_slang`` does not take, so the proof reads the sources with
``SYNTHESIS`` defined and the harness carries the properties. Lists are
checked in phase 1, between the deferred link of phase 0 and the list
apply's write. The induction runs at depth 3, so the two states it assumes
before the one it checks always include a phase 1 state with the lists
checked. Yices left the step open at depths 3 and 4. The range properties
hold trivially at 4 children. They let the harness run at smaller sizes,
where the counterexamples of the induction were searched, and at 1 x 4 and
2 x 2 the induction closes in under three minutes.

``flag_queue_room`` needs ``queue_within_room`` to carry it through the
induction, which otherwise starts the step at depth 3 from a queue with all
eight entries taken. A squash for PIR takes one queue entry, and its
decision, killed, leaves its own list apply two slots later without a flag
write, which drains one entry. Only a stale pop adds an entry beyond that,
and only while four entries are free. In phase 1 the entries taken are
therefore at most five plus the decisions at stages 2 and 3 that will not
write a flag word, which leaves one entry for a squash.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``lists_distinct_and_linked``
     - every list, in the RAM word and as a reader sees it with the pops in
       flight merged, runs from head to tail through the next pointers with
       every child once, each a child of that parent with its entry flag set
   * - ``entries_in_lists``
     - the children of a parent with an entry flag in a tier are exactly
       that list, the link decided and not yet written, and the held pops in
       flight, so no listed child is lost or held twice
   * - ``live_child_listed``
     - a child that serves in a tier and is not on the wheel has an entry
       there
   * - ``records_find_their_node``, ``records_follow_decisions``
     - every pop that no list write has merged finds its node at the head,
       oldest first, with the right entry behind it and the second entry and
       tail its pick saw, and a stale pop's entry stays clear until a write
       merges it
   * - ``pick_view_matches``, ``apply_view_matches``, ``pick_flags_match``,
       ``list_reads_match``, ``flag_reads_match``, ``next_reads_match``
     - the views and read registers of the pick, the insertion and the list
       apply hold the current lists and flags when they are used, the
       deferred write's lists with the pops older than the youngest merged
       in each list it links
   * - ``flag_queue_room``, ``queued_bits_well_formed``
     - the flag queue never drops a late bit, and holds only wheel sets and
       entry clears
   * - ``queue_within_room``
     - in phase 1 the flag queue holds at most 5 entries more than there are
       decisions at stages 2 and 3 without a flag write
   * - ``ram_copies_equal``, ``listings_follow_excess``,
       ``insertion_follows_read``, ``quiet_until_swept``
     - RAM copies agree, committed and excess listings follow ``excess``,
       and nothing moves before the initialization sweep ends
   * - ``sweep_in_range``, ``sweep_in_phase``, ``registers_in_range``
     - the sweep count stops at its end and keeps step with the slot phase,
       and every child and parent number held in a register names a child or
       parent of the level

The harness also runs under Verilator in ``make formal-node``
(``dv/formal/node/node_formal_sim.sv``, 400,000 cycles, fill and drain
periods of 600 cycles, one map drawn at reset), once with random
choices, once with ``+stress`` (an insertion and a pick in every slot and
bursts of squashes, which starve the drain of the flag queue), and once
with ``+stress +free_cir_returns``, which lifts the hold on CIR returns.
Each run must see full and empty lists, held and stale pops, a pop beside a
deferred link and wheel returns.

The harness builds the list engine as the subscriber level does, so the
excess view of the group list engine is not in it. That view makes no list
write and no pop, and the node bench covers it with the engine's assertions
(``excess_behind_committed`` and the cases after it).

A fourth run, ``fill``, drives the harness at 4 parents and 16 children
through a fixed sequence from reset (``dv/formal/node/node_fill_tb.sv``).
Three parents each get a child stale at the head of the strict list, a
child stale at the head of the committed list and a live child behind both.
With an insertion commit in every phase 0 and a list apply write in every
phase 1, the picks then ask for six stale pops in six slots, and the sends
of the last three are squashed for PIR. The run must make at least five stale
pops and three wheel sets with every assertion on. While a stale pop
needed only three free entries, the sequence made six and the third wheel
set found the queue full at cycle 84. ``make formal-node-fill``
runs the same sequence as a bounded run with the RAM models of the proof,
outside CI, and replays a failure in the Yosys simulator. The sequence ends
with the third squash at cycle 84, so a depth of 90 cycles covers all of it.

The FIFO harness (``dv/formal/fifo/fifo_formal_tb.sv``) keeps a reference
queue of the same depth beside ``tu_fifo`` with 4-bit data and a free reset.
It checks pop order, the count, both flags, a held ``pop_valid_o`` with
stable data, a held ``push_ready_o``, and every stored entry against the
reference. Depth 1 has a single slot, depth 3 wraps its pointers by compare
and depth 4 by overflow. The harness does not run in simulation, because
``tu_fifo`` carries the same checks against its own reference queue as
concurrent SVA, which run in every bench that uses the cell.

.. list-table::
   :header-rows: 1

   * - Target
     - Method
     - Result
   * - ``make formal-fifo``
     - k-induction, smtbmc with Yices, depth 4
     - proved at depths 1, 3 and 4, induction closes at 2 steps, about 1 s
       each
   * - ``make formal-batch``, harness run
     - Verilator, seed 3141, 200,000 cycles
     - passes, 1,937 commits of three entries applied, 2,181 refused at a
       check, 787 at a write and 666 partial, 2,774 stages that replaced an
       entry
   * - ``make formal-batch``, proofs at three entries
     - PDR per property, and a cover run of 40 cycles with Bitwuzla
     - 15 properties proved, every result reached, about two minutes in all
   * - ``make formal-qm``, harness run
     - Verilator, seed 2718
     - passes, 26,937 sends, 126,720 cycles with 16 descriptors held, 496
       sends whose successor came from the link record
   * - ``make formal-qm``, bounded check at 16 descriptors
     - BMC, smtbmc with Bitwuzla, depth 10 from reset
     - passes in 32 s. Ten cycles do not reach an append behind a send
       (cycle 12 in the cover run) or a full list (cycle 37), so those
       states rest on the proofs
   * - ``make formal-qm``, cover run at 16 descriptors
     - smtbmc with Bitwuzla, depth 42 from reset
     - every cover reached in 168 s: an append behind a send at cycle 12,
       all 16 descriptors held at 37, a pointer reused through the free
       RAM at 39, and all held again after that reuse at 39
   * - ``make formal-qm``, proof of the free list alone at 16 descriptors
     - k-induction, smtbmc with Bitwuzla, depth 2
     - proved, 34 s
   * - ``make formal-qm``, proof at 4 descriptors
     - k-induction, smtbmc with Bitwuzla, depth 2
     - proved, 51 s
   * - ``make formal-qm-long``, proof at 16 descriptors, outside CI
     - k-induction, smtbmc with Bitwuzla, depth 2
     - proved, 1,852 s wall and 1,807 s CPU (limit 5,400 s)
   * - ``make formal-node``, harness runs
     - Verilator, seed 1618
     - ``random`` passes (45,196 full lists, 12,655 held and 809 stale
       pops, 7,998 wheel returns), ``stress`` passes (53,640 full lists,
       15,143 held and 1,666 stale pops), ``cir_return`` passes (55,196 full
       lists, 15,083 held and 1,721 stale pops, 13,151 wheel returns)
   * - ``make formal-node``, ``fill`` run
     - Verilator, fixed sequence at 4 parents and 16 children
     - passes, 5 stale pops and 3 wheel sets, at most 7 of the 8 queue
       entries taken
   * - ``make formal-node``, proof at 2 parents and 4 children
     - k-induction, smtbmc with Bitwuzla, depth 3
     - proved, 187 s wall and 155 s CPU in ``make formal-node`` with the
       merges that select by record count (320 s wall and 324 s CPU
       before), 386 s wall in an earlier run at load 7 (limit 1,500 s)
   * - ``make formal-node-fill``, fill sequence, outside CI
     - BMC, ABC ``bmc3``, depth 90 from reset
     - passes, 127 s wall, of which 3 s in ABC

Coverage of the requirements
----------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Covered by
   * - One enqueue and one dequeue every 2 cycles over 200,000 64 B packets
     - ``throughput``, with every shaper at its open reset entry, and
       ``admit_throughput`` with metering and WRED on every queue
   * - Shaping within 1% over the rate range
     - ``shape_rates``, and ``shape_range_fast`` and ``shape_range_slow``
       under ``make test-shaping``
   * - DRR share 1:3 with mixed packets
     - ``drr_class``, ``drr_node``
   * - Strict-priority wait
     - ``strict_wait``, ``shape_strict_wait``
   * - Every descriptor dequeued once or dropped once
     - model in every test, and the buffer model of the testbench
   * - Deficit after a visit below the head length, idle deficit zero
     - not visible at the pins; ``empty_at_visit`` checks the effect of the
       idle reset only
   * - No shaper sends beyond its bucket
     - model in every test
   * - Free list and queue lists proved at 16 descriptors and 4 queues
     - ``make formal-qm-long`` outside CI. In CI, ``make formal-qm`` proves
       the same properties at 4 descriptors and the free list alone at 16
       (see Formal proofs)
   * - A queue empties exactly at its visit
     - ``empty_at_visit``
   * - A 9,216 B packet behind a 64 B quantum
     - ``jumbo_small_quantum``
   * - A rate change while a node is backlogged
     - ``shape_rate_change``, and ``shape_spent_writes`` for a group raised
       and a subscriber lowered while they wait on the wheel, and
       ``shape_crowded_rewrite_delay`` for a subscriber raised while nearly
       every record of its level shares its wheel slot
   * - Pause asserted in the middle of a burst
     - ``pause_burst``, ``pause_parked`` and the model's pause check, and
       ``batch_pause_release`` and ``batch_pause_release_strict`` for
       releases inside a batch commit
   * - A subscriber idle long enough to wrap the timestamps
     - ``shape_idle_wrap`` (one wrap) and ``shape_idle_wrap_full`` (four)
       for a shaper, idle and waiting on the wheel, ``meter_idle_wrap`` for a
       meter
   * - Drop reasons, color and port of discards
     - model in every test, ``drops``, ``config_regs``, ``admit_random``,
       ``admit_boundary``
   * - Meter colors at the configured rates, blind and aware, police and mark
     - ``meter_accuracy``
   * - Thresholds at their boundary byte, reason order
     - ``admit_boundary``
   * - Dynamic limit shares
     - ``admit_dynamic_limit``
   * - WRED drop probability per color
     - ``wred_fraction``
   * - FIFO order within a queue
     - model in every test
   * - Credit covers every dequeue, credit saturation
     - model in every test, ``credit``
   * - Strict classes ahead of DRR classes, higher strict class first
     - model in every test, ``strict_wait``, ``config_midtraffic``
   * - Strict-tier nodes ahead of the others
     - model in every test
   * - Registers, tables, result codes, commands during initialization
     - ``config_regs``
   * - Hitless writes in mid-traffic
     - ``config_midtraffic``
   * - Tree-map writes refused while a node is in use
     - ``tree_map``, and ``group_move_waiting`` and ``shape_spent_writes``
       for nodes that wait on the wheel
   * - Reset alone, in mid-traffic, access in the first cycle after it
     - ``reset_mid_traffic``, ``first_cycle``, ``batch_reset``,
       ``admit_reset``, and ``reset_on_wheel`` with subscribers waiting on
       the wheel
   * - 64-bit counters per queue and per drop reason, read with clear,
       forwarding of events on one row
     - ``stats_counters``, ``stats_wrap``, ``stats_back_to_back``,
       ``stats_full``, model in every test that reads counters
   * - Shadowed, hitless updates of rates, weights, profiles and the tree
       map
     - ``batch_weights``, ``batch_errors``, ``batch_reset``,
       ``batch_quantum_down``, ``batch_rates``, ``batch_atomic``,
       ``batch_atomic_shaper``, ``batch_length``, ``batch_pause_release``,
       ``batch_pause_release_strict``, ``make formal-batch``
   * - 90% of the RTL lines and branches, every exclusion with a reason,
       every cover point below hit
     - ``make coverage`` over the data of every unit bench and every
       top-level test in CI, with a line and branch figure for each RTL file
       and for each unit file list of ``rtl/tu_tm.f``
   * - One-line faults drawn across the units, each killed by its test
     - ``make mutants``, each row of ``dv/mutants/mutants.tsv`` run against
       the one bench case or top-level test named in the row

Design-review findings
----------------------

.. list-table::
   :header-rows: 1

   * - Finding
     - Covered by
   * - 1, WRED average frozen above its maximum
     - ``wred_trickle``
   * - 2, negative node deficit forgiven on idle
     - ``drr_node``, second part
   * - 3, node deficit growing at every wheel return
     - ``shape_sibling_change`` (20,000 shaped packets),
       ``shape_sibling_change_full`` (1,000,000)
   * - 4, CIR return from the middle of EX
     - ``test-node`` case ``cir_return``; at the top level a committed
       subscriber among excess siblings in ``shape_committed`` and
       ``shape_committed_refill``
   * - 5, parked subscriber blocking an unpaused class
     - ``pause_parked``, first part, and the model's pause and strict checks
       under ``pause_burst`` and ``random``
   * - 6, paused strict class starving the port
     - ``pause_parked``, second part (the bulk share during the pause and the
       strict wait after the release)
   * - 7, credit hold against strict work
     - ``strict_wait`` (9,216 B bulk holding credit on two ports with
       simultaneous strict arrivals); the pause variant is not covered
   * - 8, class DRR rounds under shaping
     - ``jumbo_small_quantum`` covers the single empty decision,
       ``shape_empty_rounds`` the shaped rates. Empty decisions are not
       visible at the pins, so the count per packet is not checked
   * - 9, node rotations with small quanta
     - ``config_regs`` (quantum range), ``drr_node`` (minimum quantum)
   * - 10, stale picks and PIR squashes
     - ``shape_mixed_port``, which counts every slot outcome through the
       measurement hook below
   * - 11, pause release between S4 and apply
     - ``test-node`` case ``release_race``; not covered at the top level
   * - 12, remap of an idle subscriber with a stale entry
     - ``tree_map`` (refusal while backlogged); a stale entry alone is not
       covered
   * - 13, PIR wait replacing the CIR refill
     - ``shape_committed_refill`` at ten times the rates,
       ``shape_committed_refill_full`` at the review's rates
   * - 14, node DRR with picks in flight
     - ``drr_node``; ``test-node`` case ``drr_one_to_three``
   * - 15, overhead in the credit count
     - ``credit`` (9,216 B pool with 9,216 B packets)
   * - 16, credit granted in the first cycle after reset
     - ``credit``
   * - T1, spent head blocking the pick on the mixed port
     - ``shape_mixed_port``, with stale-head and PIR-squash slots each under
       2% of the slots
   * - T2, spent node with a live strict entry blocking the port
     - ``shape_strict_bulk``
   * - T3, two pops of one stale head unlinking a live node
     - not visible at the pins. A live node left unlinked would strand its
       descriptors, which the drain and the conservation check of every
       shaping test report
   * - T4, unknown length counted as a maximum packet
     - ``shape_range_fast`` group cases at 100 Gb/s with a 1,500 B burst
       (``make test-shaping``)
   * - T5, shaped node waiting out a sibling's turn
     - ``shape_sibling_change`` and ``shape_sibling_group``, both known
       misses of the rate while the sibling's turn outlasts the burst

Cover points
------------

The RTL carries these cover properties, and ``make coverage`` fails unless
every one is hit over the unit and top-level tests. The last column gives the
runs whose coverage data counted the point in one ``make coverage`` run.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
     - Hit by
   * - ``c_no_descriptor`` (``tu_admit``)
     - a discard for no free descriptor
     - ``test-admit``, ``drops``
   * - ``c_average_above_max_on_empty`` (``tu_admit_check``)
     - a descriptor finds its queue empty with a green WRED average at or
       above the maximum
     - ``test-admit`` (``wred_restart``)
   * - ``c_release_meets_arrival`` (``tu_admit_check``)
     - a release written in the cycle of an arrival's decision on one queue
     - ``test-admit``
   * - ``c_consecutive_arrivals`` (``tu_admit_check``, ``tu_meter``)
     - arrivals for one queue, or one meter, one slot apart
     - ``test-admit``
   * - ``c_police`` and ``c_refused`` (``tu_meter``)
     - a policed descriptor, a refused meter write
     - ``test-admit``
   * - ``c_intake_full`` (``tu_admit``)
     - a beat waiting on a full intake FIFO
     - ``test-admit``, ``drops``, ``drr_node``, ``drr_class`` and most other
       top-level tests
   * - ``c_credit_saturated`` (``tu_port``)
     - a credit return past the counter's range
     - ``credit``, ``test-port``
   * - ``c_hold_set`` (``tu_port``)
     - a port held after a credit squash
     - ``test-port`` and ten of the top-level tests
   * - ``c_hold_ended_by_pause`` (``tu_port``)
     - a hold whose failing class is paused
     - ``test-port``, ``random``
   * - ``c_append_behind`` (``tu_qm``)
     - an apply that takes its new head from an enqueue appended after the
       S4 link read
     - ``test-qm`` at every size, ``throughput``, ``random``
   * - ``c_forward_write_stage`` (``tu_stats_bank``)
     - an update whose row is being written by the operation ahead of it
     - ``test-stats``
   * - ``c_forward_oldest_write`` (``tu_stats_bank``)
     - an update whose row only the oldest forwarded write holds
     - ``test-stats``
   * - ``c_command_waits_for_event`` (``tu_stats_bank``)
     - a counter command held back a cycle by an event on its RAM
     - ``test-stats``
   * - ``c_batch_refused`` (``tu_cfg_batch``)
     - a check refused during a commit
     - ``test-cfg``
   * - ``c_batch_refused_at_write`` (``tu_cfg_batch``)
     - a write refused after its check
     - ``test-cfg`` (``batch_late_refusal``)
   * - ``c_batch_stage_replaced`` (``tu_cfg_batch``)
     - a stage that replaces a staged entry
     - ``test-cfg`` (``batch_stage_replace``), ``batch_length``
   * - ``c_batch_full_commit`` (``tu_cfg_batch``)
     - a commit of eight entries ending with result 0
     - ``test-cfg``

One ``.ci/run`` on a clean clone of the tree with the 4,096-slot wheel, the
node list proof and the rows drawn for the node pipe and shaper level gave
these figures through ``make coverage`` and ``make mutants``. Every RTL file
with logic has data, and the report gives the figures of each file and each
unit. Four files are under 90%. ``tu_qm`` has 88.3% of its lines and
``tu_qm_free`` 89.3%, which leaves the queue-manager unit at 88.5% of its
lines. ``tu_tick`` has 4 of 5 branches, because no test writes a ``TICK``
of 0, and ``tu_shaper_check`` 7 of 8, because no PIR bucket falls below the
floor of the check.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - Lines of the RTL covered (``make coverage``)
     - 90%
     - 98.1% (3,624 of 3,693)
   * - Branches of the RTL covered (``make coverage``)
     - 90%
     - 97.3% (1,514 of 1,556)
   * - Cover points hit (``make coverage``)
     - all of this plan
     - 18 of 18, and 19 of 19 in the RTL
   * - Mutant rows (``make mutants``)
     - each killed by its case or proved equivalent, at most two waived
     - 53 rows. Of the 45 in the last whole run, 38 killed, 5 proved
       equivalent by eqy and 2 waived (m04, m08), with m40 killed since by
       ``stale_reads``. The eight rows added since (m55 to m60, and m15 and
       m23 back at their lines in ``tu_node_pipe.sv``) were run one by one.
       Seven were killed, and m59 was proved equivalent by eqy on
       ``tu_shaper_control``

Results
-------

Every test above passes on the product-size top, built and run by
``make test-top`` with the fixed state seed of ``dv/tb/tb.mk``, except the
tests that the known issues list. The policy tests measured the following
figures.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - ``drr_class`` byte ratio
     - 3.00 within 1%
     - 3.0087
   * - ``drr_node`` byte ratio
     - 3.00 within 1%
     - 2.9995
   * - ``drr_node`` share of the single-jumbo subscriber
     - 0.50 within 1%
     - 0.5000
   * - ``strict_wait`` longest wait
     - 336 cycles with an empty strict queue
     - 336 cycles
   * - ``jumbo_small_quantum`` latency of a lone jumbo
     - 31 cycles (a lone 64 B packet at 29 cycles, plus one slot)
     - 31 cycles
   * - ``jumbo_small_quantum`` byte ratio
     - 3.00 within 1%
     - 2.9956
   * - ``empty_at_visit`` sibling packets between refills
     - 10
     - 10
   * - ``config_midtraffic`` ratios before, after and restored
     - 1.00, 3.00, 3.00 within 1%
     - 1.0002, 2.9998, 3.0015
   * - ``config_midtraffic`` bytes to the DRR class under strict
     - 0
     - 0
   * - ``pause_parked`` waits of a class 0 and a strict packet posted to a
       parked subscriber
     - before the release, and 336 cycles for the strict one
     - 43 and 29 cycles
   * - ``pause_parked`` bulk share of two subscribers while the strict class
       of one is paused
     - 1.00 within 1%
     - 1.0006
   * - ``pause_parked`` last of ten strict packets after their class is
       released
     - 356 cycles
     - 36 cycles
   * - ``admit_throughput`` enqueue and dequeue rate
     - 1 per 2 cycles
     - 1.000 and 1.000
   * - ``meter_accuracy`` green, yellow and red rates of four meters
     - within 1% of CIR, PIR − CIR and the offered rate less PIR
     - within 0.07% (largest gap: aware mark yellow, 12.4921 against 12.5
       B per cycle)
   * - ``admit_dynamic_limit`` share of each queue
     - 0.3333 at alpha 1 and 0.1667 at alpha 1/4, within 1%
     - 0.3330 and 0.1665
   * - ``wred_fraction`` drop fraction against the mean probability, green,
       yellow and red at 20,000 B
     - within 4 standard deviations
     - 0.2825 / 0.3042, 0.2335 / 0.2390, 0.3690 / 0.3695
   * - ``wred_fraction``, same at 30,000 B
     - within 4 standard deviations
     - 0.5320 / 0.5353, 0.5600 / 0.5471, 0.5155 / 0.5236
   * - ``wred_fraction``, same at 40,000 B
     - within 4 standard deviations
     - 0.7765 / 0.7684, 0.8495 / 0.8578, 0.6655 / 0.6789
   * - ``meter_idle_wrap`` train colors as expected, before and after 3.25
       wraps
     - 26 of 26 both times
     - 26 and 26
   * - ``admit_random`` drop reasons seen
     - all of 1 to 9
     - all nine (fewest: 114 port-limit drops)

The statistics and batch tests measured these figures in the same run.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - ``stats_back_to_back`` dequeues of one queue under reads with clear
     - 1 per 2 cycles
     - 1.000 per 2 cycles
   * - ``stats_back_to_back`` events one cycle outside a counter read
     - more than 0
     - 737
   * - ``stats_full`` discards for no descriptor
     - 200 or more
     - 200
   * - ``batch_weights`` class and node ratios before the batch
     - 3.00 within 1%
     - 2.9955 and 3.0016
   * - ``batch_weights`` class and node ratios after the batch
     - 3.00 within 1%
     - 2.9977 and 2.9995
   * - ``batch_weights`` witnesses admitted out of order
     - 0
     - 0 (20 before the batch, 220 after)
   * - ``batch_weights`` commit of eight entries under load
     - none stated
     - 110 cycles
   * - ``batch_quantum_down`` ratio before and after the swaps
     - 1.00 and 3.00 within 1%
     - 0.9999 and 2.9988
   * - ``batch_rates`` class and node ratios before the batch
     - 3.00 within 1%
     - 2.9999 and 2.9988
   * - ``batch_rates`` class and node ratios after the batch
     - 3.00 within 1%
     - 2.9998 and 2.9978
   * - ``batch_rates`` subscriber raised from 2 to 5 Gb/s, 9,216 B
     - 1.00 within 1% over 300,000 cycles
     - 1.0000 (51 packets over 300,800 cycles)
   * - ``batch_rates`` group lowered from PIR 8 to 3 Gb/s, 1,500 B
     - 1.00 within 1% over 300,000 cycles
     - 1.0001 (195 packets over 311,984 cycles)
   * - ``batch_rates`` return of the subscriber parked at 1 Mb/s, then set
       to 1 Gb/s
     - 41,290 cycles after the commit (refill time plus 257 ticks and
       4 × 4 + 200)
     - 24,446 cycles, with the refill at 1 Gb/s done by 24,626
   * - ``batch_rates`` meter green and green plus yellow rates after the
       batch, 8 Gb/s offered over 315,440 cycles
     - 0.9375 and 1.5625 B per cycle, within one burst, one packet and one
       tick of refill (0.0430 and 0.0812)
     - 0.9389 and 1.5667, with 294,743 B dropped as red
   * - ``batch_rates`` commit of eight entries under load, with beats taken
       and descriptors out while it ran, and descriptors out between the last
       busy and the first done read
     - none stated
     - 302 cycles, 5 beats and 5 descriptors (the last 13 cycles after
       ``BATCH_CMD``), 0
   * - ``batch_atomic`` class and node ratios before, between the refused
       batches and the corrected one, and after it
     - 3.00 within 1%
     - 3.0037 and 2.9958, 2.9975 and 3.0017, 2.9956 and 3.0030
   * - ``batch_atomic`` refused batches, meter and then class entry last
     - result 1, entry 7, code 3, and no witness admitted with a new profile
     - both as targeted, 120 of 120 witnesses old each time
   * - ``batch_atomic`` witnesses of the corrected batch admitted out of
       order
     - 0
     - 0 (20 before the batch, 220 after)
   * - ``batch_errors`` short node quantum second and class quantum of 63
       last in a batch of eight stages in seven slots
     - result 1 naming the entry with code 3
     - entry 1 and entry 6, code 3, no entry changed
   * - ``batch_length`` busy time of eight shaper entries idle and under
       load, eight mixed entries, and a repeated shaper stage
     - below 1,256, 1,256, 528 and 192 cycles (40 + 48 × n + 104 × s)
     - 609, 609, 162 and 105 cycles at the last read that showed busy
   * - ``batch_pause_release`` releases inside the commit, and busy time of
       a batch of eight with five shaper entries
     - 6 of 6, at least 16 cycles before the last busy read, and 944 cycles
     - 6 of 6 (26 to 387 cycles after the ``BATCH_CMD`` write), 417 cycles
   * - ``batch_pause_release`` released packets out before busy fell, and
       rounds with a released packet never out
     - 0 and 0
     - 0 and 0. In the strict rounds queue 210 left from 9 to 149 cycles
       after the first free read, and in the bulk rounds from 37 to 2,567
   * - ``pause_strict_write_active`` last packet of the class made strict
       while paused, its subscriber active in class 0
     - 898 cycles after the release
     - 551 cycles, with no bulk packet of the port between its first and its
       last packet
   * - ``strict_write_backlogged`` last of the 11 packets queued when the
       class was made strict
     - 842 cycles after the write
     - 494 cycles, with no bulk packet of the port before the last
   * - ``batch_pause_release_strict`` releases inside the commit, busy time,
       and last strict packet after the first free read
     - 6 of 6, 736 cycles, and 356 cycles
     - 6 of 6 (26 to 258 cycles after the ``BATCH_CMD`` write), 288 cycles,
       and 30 cycles in every round
   * - ``pause_strict_write`` last packet of the class made strict while
       parked, after the release
     - 898 cycles
     - 551 cycles (the first out 37 cycles after the release)
   * - ``batch_length`` PIR bucket of idle subscriber 16 after a PBS of
       1,500 B was replaced by 1 MB in the batch
     - above 1,000,000 B
     - 1,048,576 B

The longest strict wait sits exactly on its bound, so that test passes with
no margin.

Shaping results
---------------

The shaping tests were run after the node scheduler and the shaper engine
were reworked for shaped throughput, on the ``make build-top`` binary with
the 4,096-slot wheel, each test alone with the state seed of ``make
test-top``. Rates are given as
measured over configured. The rows that say so were measured before the
rework and have not been repeated.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - ``shape_rates``, eleven cases from 1 Mb/s to 100 Gb/s, the subscriber
       at 100 Gb/s with 64 B and a 1,500 B burst among them
     - 1.00 within 1%
     - 0.9998 to 1.0001, and 1.0000 at 100 Gb/s
     - ``make test-top``
   * - ``shape_empty_rounds`` at 20, 50 and 100 Gb/s
     - 1.00 within 1%
     - 1.0000, 1.0000, 1.0000
     - ``make test-top``
   * - ``shape_rate_change`` at 1 Gb/s, 3 Gb/s, 400 Mb/s, and the parked
       node at 1 Gb/s
     - 1.00 within 1%
     - 1.0000, 1.0000, 1.0000, 1.0000
     - ``make test-top``
   * - ``shape_rate_change`` first departure of the parked node after its
       change
     - 33,011 cycles (refill at 24,735 plus 8,192 + 36 + 48)
     - 24,744 cycles
     - ``make test-top``
   * - ``shape_idle_wrap`` packets in the burst before and after the idle time
     - 18 and 18
     - 18 and 18, then 1.0000 of 10 Mb/s
     - ``make test-top``
   * - ``shape_idle_wrap`` return of the subscriber that waited 8,520,782
       cycles across the wrap, after its refill
     - 84 cycles (the return lateness of two entries and 48)
     - 14 cycles
     - ``make test-top``
   * - ``shape_strict_wait`` longest wait
     - 336 cycles with an empty strict queue, plus any wait for its own PIR
     - 34 cycles, 302 cycles inside the bound at worst
     - ``make test-top``
   * - ``shape_strict_bulk`` strict waits against the bound from the return
     - 0 cycles over or less, four or more packets of the first sweep
       meeting a spending bulk packet, eight or more placed in the 8 cycles
       before the flip, port quiet 624 cycles or less
     - 299 cycles inside the bound at worst, 8 packets of the first sweep,
       17 placed, 524 cycles
     - ``make test-top``
   * - ``throughput`` with every shaper at its open reset entry
     - 1 enqueue and 1 dequeue per 2 cycles
     - 1.000 and 1.000
     - ``make test-top``
   * - ``throughput_shaped``, every subscriber at 41.0 Mb/s with a 1,500 B
       burst
     - 1 enqueue and 1 dequeue per 2 cycles
     - 0.999 (under the limit of 0.999, fails) and 1.000, with 7,323
       departures that left a bucket spent in the window (0.0458 per
       departure, 0.0131 to 0.0838 by quarter). Before the event share of
       the insertion channel, 1.000 and 1.000
     - ``make test-top``
   * - ``shape_spent_writes`` moves of a subscriber and of a group that
       wait on the wheel, by single writes and by a batch
     - result 0 for each
     - result 0 for each (before the rework of the insertion channel,
       result 2 through 22 retries over the whole wait)
     - ``make test-top``
   * - ``shape_spent_writes`` departures that end a wait after a map write,
       after a rate raise, after a rate cut and after a batch move, from the
       refill (for a rate write, the latest refill that the write allows)
     - 118, 118, 161, 118 and 118 cycles after the refill (for the rate
       writes the later of the return bound and W + 24 + 2 × 4 + 48 cycles
       after the write began)
     - 14, 20, 17, −70 and 19 cycles after the refill
     - ``make test-top``
   * - ``shape_spent_writes`` moves of a listed group, single and batch
     - result 2, and batch result 1 with code 2
     - result 2, and batch result 1 with code 2
     - ``make test-top``
   * - ``shape_spent_writes`` single and batch moves of group 7 timed from
       96 cycles before to 60 cycles after its refill
     - result 0 while the group surely waits, otherwise 0 or 2 (batch 1
       with code 2) with the next departure on the port the result names
     - single writes: result 0 for the 14 moves done 10 or more cycles
       before the refill and for 10 of the 12 after, result 2 for the two
       sent 5 and 11 cycles after the refill. Batches: result 0 for all 26,
       each busy about 48 cycles. Every departure on the named port, and
       the returns that ended a trial's wait 15 to 22 cycles after the
       refill
     - ``make test-top``
   * - ``shape_excess_committed`` committed subscriber and the 32 excess
       subscribers beside it
     - 1.00 within 1% each
     - 1.0002, and 0.9999 to 1.0002 (before the excess fallback of the S2
       pick, 0.857 to 0.961, fails)
     - ``make test-top``
   * - ``shape_return_activations`` latest return during the flood, with
       up to 8 returns due
     - 150 cycles after the refill (96 without the 6-cycle terms)
     - 72 cycles over 2,819 returns, at 0.9435 beats per slot (before the
       intake hold, no return at all during the flood, fails)
     - ``make test-top``
   * - ``shape_return_activations`` rates of the eight subscribers over the
       flood
     - 1.00 within 1%
     - 0.9999 to 1.0002
     - ``make test-top``
   * - ``batch_shaper_crowded`` waits that end in one 4-step window, and
       busy time of the commit
     - 48 or more, and 1,256 cycles
     - 64 of 64, and 543 cycles (before shaper entries of a batch stopped
       waiting for the wheel walk and event room, busy for the whole 100,000
       cycles the testbench waits, with none of the 64 returns made)
     - ``make test-top``
   * - ``batch_shaper_crowded`` latest return after the later of the refill
       and the fall of busy, for the other subscribers and for the written
       ones
     - 17,798 cycles, and 155,916 cycles from the fall of busy
     - 290 and 216 cycles
     - ``make test-top``
   * - ``shape_drr_sibling_waiting``, subscriber held by its PIR (quantum
       share 0.60), then its DRR siblings at 1:3
     - 1.00 within 1%, 3.00 within 1%, and the light sibling at 0.1000 of
       the charged bytes or more
     - 0.9983, 2.9987, and 0.1901 (the shaped node 0.2397, the heavy
       sibling 0.5702, the port at 1.0000 of its MAC)
     - ``make test-top``
   * - ``shape_drr_sibling_waiting``, subscriber at its quantum share below
       its PIR, waiting for its bucket in its turns, against the light
       sibling and the siblings' share
     - 1.00 within 1%, 3.00 within 1%, and the PIR not exceeded
     - 1.0017, 2.9952, and 0.8447 of the PIR
     - ``make test-top``
   * - ``shape_crowded_rewrite_delay`` waits of the 4,032 crowd subscribers
       that end in one 4-step window, control and written rounds
     - three quarters or more
     - 4,032, 4,031 and 4,030 of 4,032, each round spread over 5 cycles
     - ``make test-top``
   * - ``shape_crowded_rewrite_delay`` background returns due between the
       write and the crowd, without and with the write
     - the return bound, plus 16,400 cycles with the write
     - 26 cycles without, 2,796 and 4,006 cycles with the write (the second
       written round moved the crowd half a slot later)
     - ``make test-top``
   * - ``shape_crowded_rewrite_delay`` written subscriber raised to 10 Gb/s
       while it waits, from the ``TABLE_CMD`` write
     - 24,699 cycles (W + 24 + 2 × n + 48, with n and the spends of the run)
     - 2,883 and 4,123 cycles
     - ``make test-top``
   * - ``shape_crowded_rewrite_delay`` latest crowd and background returns
       after their refill, control and written rounds
     - the return bound with n returns due (34,714 cycles for the worst
       crowd return of the control round)
     - crowd 8,522, 8,518 and 8,209 cycles, background 8,435, 8,415 and
       8,186, all while the crowd's own returns are made
     - ``make test-top``
   * - ``reset_on_wheel`` shaper entries at their reset value after a reset
       with 32 subscribers on the wheel, and subscribers silent after it
     - 33 of 33, and none
     - 33 of 33, and none
     - ``make test-top``
   * - ``reset_on_wheel`` first burst and rate of the parked subscriber set
       to 100 Mb/s after the reset
     - 18 packets, then 1.00 within 1%
     - 18, then 1.0000
     - ``make test-top``
   * - ``shape_open_writeback``, reset entries written back
     - result 0, then 1 dequeue per 2 cycles
     - result 0 for all three, 1.000
     - ``make test-top``
   * - ``shape_sibling_change`` shaped rate, then share
     - 1.00 within 1%, then 3.00 within 1%
     - 0.9603 (19,751 packets, fails), then 2.9982
     - ``make test-top``
   * - ``shape_sibling_group`` shaped group rate, then share
     - 1.00 within 1%, then 3.00 within 1%
     - 1.0000 (19,805 packets), then 3.0009
     - ``make test-top``
   * - ``shape_sibling_control`` share
     - 3.00 within 1%
     - 2.9982
     - ``make test-top``
   * - ``shape_committed`` committed subscriber, group, excess share
     - 1.00, 1.00 and 3.00 within 1%
     - 1.0000, 1.0000, 3.0000
     - ``make test-top``
   * - ``shape_committed_refill``
     - 100 Mb/s within 1%
     - 1.0000
     - ``make test-top``
   * - ``shape_committed_refill_full``
     - 10 Mb/s within 1%
     - 1.0000 (42 packets over 20.4 million cycles)
     - ``make test-shaping``
   * - ``shape_mixed_port`` subscribers at 10 and at 120 Mb/s
     - 1.00 within 1%
     - 0.9999 to 1.0001, and 1.0001 to 1.0007
     - ``make test-shaping``
   * - ``shape_mixed_port`` load carried, and dequeues per slot
     - 0.99 of the offered load or more
     - 1.0008, at 0.7145 dequeues per slot
     - ``make test-shaping``
   * - ``shape_mixed_port`` slots squashed for PIR and slots popping a stale
       head
     - each under 0.02 of the slots
     - 0.0000 and 0.0142, with 0.2700 of the slots idle
     - ``make test-shaping``
   * - ``shape_range_fast``, 72 cases from 100 Mb/s to 100 Gb/s
     - 1.00 within 1%
     - 72 within 1%, 0.9976 to 1.0053
     - ``make test-shaping``
   * - ``shape_range_fast_short_tick``, the same 72 cases at ``TICK`` 8
     - 1.00 within 1%
     - 71 within 1%, a subscriber at 1 Gb/s with 64 B and a 1,500 B burst
       at 0.9726 (fails), the others 0.9969 to 1.0062
     - ``make test-shaping``
   * - ``shape_range_slow``, 20 cases from 64 kb/s to 10 Mb/s
     - 1.00 within 1%
     - 0.9998 to 1.0003
     - ``make test-shaping``
   * - ``shape_idle_wrap_full``, four wraps (33.6 million idle cycles)
     - 18 and 18
     - before the rework: 18 and 18, then 1.0001 of 10 Mb/s
     - ``make test-shaping``
   * - ``shape_sibling_change_full`` over 1,000,000 packets
     - 1.00 within 1%, then 3.00 within 1%
     - with the 512-slot wheel: 0.9600 (999,717 packets, fails), then
       2.9906
     - ``make test-shaping``

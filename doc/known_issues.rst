Known issues
============

Each line is a missed target, a failing test kept in the suite, a weakness
found by a test, a probe or by reading the design, or a gap in what was run.
Every unit of the requirements is built. The later work of the requirements
(multicast, ECN marking, per-flow buckets, PFC generation, hitless moves of
subscribers) is not.

Failing tests and missed targets
--------------------------------

These shaping tests fail and stay in the suite, listed in
``dv/tests/known_failing.txt``.

- ``shape_sibling_change``: a subscriber at 10 Gb/s with 64 B packets and a
  1,500 B burst, beside a backlogged sibling with three times its quantum on
  a port limited by its MAC, gets 0.9601 of its rate in ``make test-top``
  (0.36 before wheel returns resumed the turn at the head, design-review
  finding 17). The rest is lost at the end of each of its own turns, when it
  goes to the tail and waits out what is left of the sibling's 30,000 B
  turn, longer than the 1.2 us in which its bucket fills to the cap. The 1:3
  share after its PIR is opened is within 1% (design-review finding 3).
- ``shape_rates``: a subscriber at 100 Gb/s with 64 B packets and a 1,500 B
  burst gets 0.65 of its rate. Every other case of the test is within 1%.
  Replacing the check's two-tick refill by the rounded full refill left this
  case at 0.6468, because its node is written every few ticks.
- ``shape_empty_rounds``: at 100 Gb/s with a 1,500 B burst, a 64 B class
  quantum and 9,216 B packets the rate is 0.9896 of the setting (design-review
  finding 8), with the two-tick check and with the rounded full refill alike.
  The 20 and 50 Gb/s cases are within 1%.
- ``shape_range_fast`` (``make test-shaping``): 62 of 72 cases are within
  1%. Nine others are every 100 Gb/s case with a 1,500 B burst, at every
  level: 0.67 to 0.76 with 64 B packets, 0.990 with 9,216 B and 0.96 to 0.99
  with mixed lengths. The tenth is a subscriber at 1 Gb/s with 64 B packets
  and a 1,500 B burst at 0.946 while many nodes share the wheel. With a 1 MB
  burst 100 Gb/s is within 1%. The subscriber and group at 100 Gb/s with 64 B
  packets fell from 0.745 and 0.756 to 0.668 and 0.710 when a waiting node
  was no longer returned by a refresh or a CIR visit and a refused node lost
  its PirSpent. Local builds that restored either one measured 0.745 and
  0.756 again, and one with the return level disabled measured 0.668 and
  0.710. Restoring the PirSpent also took ``shape_mixed_port`` back to 65%
  carried, so it was left out.
- ``shape_range_fast_short_tick`` (``make test-shaping``): at ``TICK`` 8, 71
  of 72 cases are within 1%. A subscriber at 100 Gb/s with 64 B packets and a
  1,500 B burst gets 0.9784.
- ``shape_mixed_port`` (``make test-shaping``, design-review finding 10): the
  500 subscribers at 120 Mb/s get 0.764 to 0.799 of their rate, the 3,596 at
  10 Mb/s measure 0.985 to 1.050, and 86% of the offered load is carried,
  at 0.611 dequeues per slot, with the check's rounded refill and the S2
  group skip below. The target is every subscriber within 1% and 99% of the
  offered load, about 0.71 dequeues per slot. The figures are from the test
  run alone on the ``make build-top`` binary with the state seed of ``make
  test-top``. Each change alone gave 72% (rounded refill) and 76% (group
  skip), against 67.5% with neither and 65% before the shaper's return
  level. The shaper's events are not the limit.

  Before the rounded refill, we classified every slot in a local build of
  the top with counters at S1 to S5 (``make JOBS=2 build-top``, then ``shape_mixed_port`` with
  ``+verilator+rand+reset+2 +verilator+seed+4099``, 900,000 slots inside the
  measurement window). S1 found the port eligible and S2 found a group in
  every slot, and the insertion channel never held a shaper event back.

  ==========================================================  ======  =====
  Outcome of the slot (per slot)                              Before  After
  ==========================================================  ======  =====
  Decision passed S5 and was sent                             0.482   0.543
  Stale subscriber head popped at S3                          0.352   0.185
  of which a repeat of a pop still in flight                  0.253   0.066
  Squashed at S5 for the subscriber's PIR                     0.086   0.155
  Killed at S3 or S4 behind a squash of the same subscriber   0.072   0.110
  Group popped at S3 with no subscriber left in its tier      0.010   0.011
  ==========================================================  ======  =====

  A subscriber spends its burst, goes on the wheel by ``ShaperPirSpent`` or
  a squash, and leaves its entry in the list, which costs a slot to pop when
  it reaches the head. Before the change the head stayed in the list view
  for the four slots until its pop was applied, and S3 popped it again in
  every one of them in which the second entry was not ready (held back by
  its margin in 0.161 of the slots, stale in 0.055, absent in 0.037). S2 now
  takes the second group while a subscriber pop through the head group is
  in flight. The loss has moved to squashes for the subscriber's PIR and the
  younger picks they kill, 0.265 of the slots together. Serving the second
  entry and popping a stale head in the same apply would also remove most
  first pops, but the apply would then read and clear the flags of two
  children, and the three flag copies are busy in both phases.
- ``shape_committed_refill_full`` (``make test-shaping``) was last run
  before the shaper sent a CIR return ahead of a PIR return. Then nine of ten
  subscribers of a fully committed group never sent. Its short forms now
  pass in CI (``shape_committed``, ``shape_committed_refill``). The long run
  has not been repeated.
- ``shape_sibling_change_full`` (from ``make test-shaping``, run alone with
  the same flags) gives the shaped subscriber 0.9600 of 10 Gb/s over
  1,000,000 packets, for the reason given under ``shape_sibling_change``,
  and the 1:3 share after its PIR is opened at 2.9982.
- A bucket gains a whole tick of refill at once. With the reset ``TICK`` of
  64 a 100 Gb/s bucket gains 2,000 B per tick, more than a 1,500 B burst, and
  even at ``TICK`` 8 the wheel return and the check's refill allowance lose
  part of a 1,500 B burst at 100 Gb/s. The 1% shaping target is therefore
  missed at 100 Gb/s with the smallest burst. A finer refill alone would not
  close it, because a spent node also waits for whole ticks on the wheel and
  its bucket reaches the cap within that tick. It would need a refill from a
  sub-tick time (with the reciprocal of ``TICK``) together with a node that
  stays listed while one tick of its rate covers its burst. Neither is built.
- The shaper alone at 1 Mb/s and 64 kb/s (``make test-shaper-rates``, 32
  subscribers at each rate for 120 million cycles) measured 0.99983 and
  0.99987 of the rate, in 16 minutes on one core.
- Timing at 400 MHz is known only before placement, where wires have no
  delay. The full product top with every unit (``make synth``) gave 630,157
  cells, 1,329,116 um2, 128 SRAM macros and 2,977 register-file macros of
  128 × 64 (most of them for the counter, occupancy and meter RAMs), and
  +97.4 ps to flops and +104.0 ps to macros. That run was made from the tree
  before the node scheduler's wheel and pause-list bits moved into RAM and
  before the shaper's return level and refill bound, so those changes (the
  head push decision and the shifted refill of the shaper check among them)
  have not been timed. The run took about 4 hours.
- No layout has been run, and the layout top is far above the 30,000 to
  40,000 cells that the stock flow routes in about an hour. Its configuration
  is now 32 subscribers, 2 groups, 16 ports, 512 descriptors and 32 meters.
  The one synthesis (109,573 cells) had 8 groups and predates the shaper
  engine, the statistics, the meter bank and the admission thresholds. The
  current top has not been synthesized. A word-level Yosys count (read as in
  ``make elab``, then ``opt``, ``memory -nomap`` and ``stat``) gives 52,658
  flop bits, most of them in logic whose size the configuration struct does
  not set.
- These sizes are fixed by constants rather than configuration fields, so
  the layout top cannot shrink them:

  - ports: 16, because ``tu_node_pause`` and ``tu_node_sched`` index per-port
    arrays with the full port number, and ``tu_port``, ``tu_admit_check`` and
    ``tu_cfg`` size per-port state by ``MaxPorts``
  - threshold and WRED profiles: 16 each, set by the 4-bit profile fields of
    ``queue_profile_t``. A profile count in ``tu_cfg_t`` would be needed.
  - classes: the class scheduler's S4 multipliers and compares are built for
    ``ClassSlots`` (8) whatever ``NumClasses`` is
  - shaper wheel: 256 slots (``Slots`` in ``tu_shaper_wheel``)
  - drop-reason counters: 16 (``NumReasons`` in ``tu_stats``)
  - shadow batch: 8 entries (``BatchEntries`` in ``tu_cfg``)
  - RAMs of 4,096 bits or less stay in flops (``MaxFlopBits`` in
    ``tu_macro_pkg``), so the 16 port shapers (3,776 bits) and the WRED
    table (4,096 bits) are flops at every size

Design weaknesses
-----------------

Enqueue path

- Timing of the meter and admission stages has not been measured since the
  meter bank was added. The longest paths by reading are M4 of the meter (a
  four-way forward select, a three-operand add, the cap and the color) and
  phase 1 of E4 (a shift of up to 15 places, a signed compare, the color
  select and the reason priority).
- The threshold and WRED tables (4,656 bits, with 510 more for the port
  limits and the buffer size) are flops, and each descriptor copies 367 bits
  of table fields and its random number into its E3 stage register. Reading
  the tables from a one-read one-write RAM in phase 1 of E2 would fit the
  pipeline, because a single read per slot leaves its data in place through
  both cycles of E3, table reads can take phase 0, and a table write in the
  read cycle returns the old entry whole. It would save little, because both
  tables are at most 4,096 bits and so stay in flops, and the RAM's read
  register takes the place of the E3 copy. Only the separate table-read
  multiplexer would go. The saving needs the WRED table on register files.
- The meter RAM is read and written in every cycle by arrivals and the refresh
  sweep, and a meter read cannot return the bucket contents.
- Each queue takes 90 bits of occupancy RAM (admitted total, released total
  and average) in two one-read one-write RAMs instead of the 60 bits planned.
  With ``TU_ASAP7_MACROS`` these map onto 512 register-file macros, and the
  meter RAM onto 128 more. Neither tiling has been placed.
- Meter rates are checked against 64 kb/s and 100 Gb/s only when a meter is
  written, so a later ``TICK`` change can leave a meter outside that range.
- The WRED average is a whole number of bytes rounded toward minus infinity,
  so with weight w it stays up to 2^w − 1 B below a steady queue. The drop
  threshold has a resolution of span / 65,536, and a span of 0 drops every
  descriptor whose average is above min.
- Descriptors in use, like the byte counts, see a release two cycles late, so
  reason 4 can fire for a descriptor that the queue manager could just have
  taken.
- ``tu_shaper_level`` keeps an initialization sweep counter of its own
  instead of ``tu_init_sweep``, and its address steps past the last entry
  when the sweep ends.

Configuration and statistics

- ``tu_cfg`` has no time-out on a table command. Every table number it
  accepts has an owner in the build (``BuiltTables`` in ``tu_tm``), so every
  command that starts ends.
- A batch checks only its tree-map entries before writing. A value refused
  by another table's unit (a node quantum under 9,216 plus overhead, a rate
  out of range) is found while writing, so that batch ends partly written
  with result 2.
- The batch drain wait is fixed at 32 cycles, derived from the pipeline
  depths. Activations still queued in the node scheduler's insertion channel
  after it are not seen by a tree-map check, as for a single write.
- The counter RAMs (3 × 32,768 × 128 bits) tile onto 512 register-file
  macros each at the product size, which makes them the largest macro group
  of the block.
- A write to a table data register in the same cycle as a table read ends is
  lost, and the entry read is kept (stated in the interface specification).

Decision pipeline

- Timing of the node scheduler's S2 and S3 paths, from the flag RAM outputs
  and the merge of the held wheel sets to the pick, has not been measured.
  Nor has the push decision of a resuming subscriber, which runs from a flag
  RAM output through the merged list view to the flag and link RAM
  addresses in one phase 0.
- The node scheduler's flag RAMs are kept in three copies and its list RAMs in
  two, to give the reads of a slot on one-read one-write RAMs.
- A node rotation costs a decision slot, and picks made before an apply can
  run a head into debt that needs more rotations. With all packets 9,216 B and
  the minimum node quantum, only about 53% of slots send (node bench).
- The margin that a node stores at a wheel return is taken when its bucket
  has just turned positive, and it is stale by the time the node reaches the
  head of its list. S2 and S3 therefore also take the second entry when it
  has fewer picks in flight than the head. With PIR-limited 64 B senders
  summed to 93% of the slot rate, the node bench (``make test-node``,
  ``margin_skip``) carries 99.84% of the summed PIR at subscriber level but
  only 97.6% at group level, with 0.30 and 0.74 squashes per PIR turn. Only
  the subscriber-level figure is checked. Resuming turns at the head cost
  the subscriber level 0.14 points of that figure.
- Groups do not resume their turn at the head after a wheel return or a
  tier move, so a shaped group beside a DRR sibling group with a larger
  quantum waits out the sibling's turn as subscribers did before
  design-review finding 17. Pushing groups as well carried 90.9% of the
  summed PIR in ``margin_skip``. No top test covers the group case.
- A node that sends one minimum packet per wheel turn needs a
  ``ShaperPirSpent`` and a ``ShaperPirReturn`` per packet, and the insertion
  channel takes one event per slot behind activations. Under the mixed load
  of design-review finding 10 that is more than one event per slot, so wheel
  returns fall behind. The lateness reached there has not been measured.
- When the group being added to a port's strict list waits on the shaper
  wheel, S1's early pick of that port finds an empty list and wastes one slot.
- Without a credit hold while strict work waits, stale or paused entries in a
  strict list cost a few extra picks until they are popped.
- The pause drain serves ports in fixed priority, lowest port first.
- A subscriber-map write checks the node scheduler's own state only, so an
  activation still inside the queue manager is not seen. Refusal for a
  remaining stale entry is not tested directly.
- Class deficits saturate at 2^17 − 1 B. Serving a strict class clears its
  deficit.
- A class table write waits while a fast-forward decision of its subscriber
  sits in S4, with no proven bound on the wait.
- ``credit_ok`` does not see a credit return in the same cycle, so a check can
  be one cycle pessimistic.
- The output bus relies on each source sending at most one descriptor per
  slot, which an assertion checks.

Shaper engine

- The shaper check rounds the ticks elapsed since the node's last write down
  to their three leading bits, which can leave out up to a fifth of the
  refill past seven ticks, and it ignores refresh and wheel writes made while
  the decision is in flight. A decision can therefore still be squashed for a
  bucket that is positive. Such a refusal costs the node scheduler a park and
  a return. While the event FIFO is more than half full every check is low,
  so every decision through that level is squashed until the node scheduler
  takes events again.
- A shaper table command holds its node for about 14 cycles. Decisions
  through it are refused at port level in that time, which squashes the
  younger decisions of the whole port.
- A node has one wheel record per bucket, and staleness is kept in the entry's
  flags rather than a generation tag. When a table command returns a waiting
  node early, or raises its rate, the node's next PIR return can wait for the
  older record and be late by up to 256 ticks. For the same reason a refresh
  no longer returns a waiting node, so a node whose record estimate was far
  early waits for that record.
- A node spent while its level's event FIFO holds four or more entries
  returns at min(PBS / 2, 128 ticks of PIR) and then sends that much in one
  run. Measured over a short window its rate can be off by up to that level
  over the window's bytes. The unit bench checks the rate with the bucket's
  change credited (``return_level``), which leaves that error out.
- A refresh or wheel visit is dropped while a decision touches the node. A
  CIR record of a node that is sent in every few slots is then visited again
  every tick until the node's own charge returns it to the committed tier.
- The shaper treats ``TICK`` below 8 as 8, and the forwarding relies on it.
  Rates are per tick, so every rate must be rewritten after ``TICK`` changes.
- The CIR bucket is charged in the excess tier too, and is held at −1 MB
  (less one packet) at worst. A node that has sent far above its CIR returns
  to the committed tier only after that debt is refilled.
- The reset rate of every shaper is the top of the rate format (about 25 Tb/s
  at ``TICK`` 64), which software cannot write back. The open setting is
  therefore not 100 Gb/s with 1 MB bursts as first planned.
- Three modules are past the 600-line split, counting the non-blank,
  non-comment lines ahead of their assertions: ``tu_node_sched`` (724, about
  half of them instance port lists), ``tu_node_list`` (652) and
  ``tu_shaper_level`` (626).
- The wheel heads (two levels × 256 slots × 13 bits) and the port buckets are
  in flops.

RAMs and timing

- Only the descriptor RAM has a registered read mux. The link and free-pointer
  RAMs keep a combinational 32-row mux over 32 macros each, and the queue-row
  and class RAMs a 32-row mux over 256 register files each, because they are
  read inside the S4 loop. Their timing is known only before placement, where
  wires have no delay, so these muxes and the address fan-out to every tile
  remain the likely critical paths after placement.
- The S4 loop (queue-row and class RAMs, class pick, link RAM address) crosses
  the queue manager and the class scheduler. At product size it has only been
  timed as the sum of its segments in the unit runs (+197 ps before
  placement), and the class scheduler alone meets 400 MHz by 70 ps with
  1,000 ps of input delay on ``row_i``.
- The timing hook after synthesis replaces the synthesis buffers with the
  flow's pre-placement buffering in the netlist that ``make pnr`` then
  floorplans. No layout has been run since.
- The behavior of the macros on a same-cycle read and write (old data) rests
  on the project's own models, because the macros' Liberty files do not state
  it.

Verification gaps
-----------------

- ``.ci/run`` took 53 minutes on an 8-core machine that was also running a
  synthesis, against the half hour aimed at, and sums to 164 minutes of CPU
  time (about 85 minutes on 2 cores). The mutant
  stage takes about two thirds of it, most of that in the shaper, node and
  class benches, which every row of those units runs whole.
- The queue-manager proof at the 16 descriptors of the requirements
  (``make formal-qm``, task ``descriptors16``) is undecided, so the target
  fails. Its induction step at depth 2 is still open when the target stops it
  at 600 s. The same properties are proved at 4 descriptors in 158 s by the
  same target, and at 16 they pass in its harness run and in the proof and
  unit builds of ``make test-qm``.
- The admission bench (``make test-admit``) runs a reduced build of 512
  queues, 16 meters and 256 descriptors, and checks the color-aware meter
  rates against upper bounds only. Admission and metering at the product size
  are run by the top-level tests.
- The shaper unit bench runs at 64 subscribers, 8 groups and 4 ports. The
  full wheel at the product size (n = 4,608) is covered by the bound's
  formula only, and the RTL asserts only that the scanner's lag stays under
  one tick per record.
- The statistics bench runs at 8 and 1,024 queues. The counter index decode
  at the product size and the side of a counter command at the pins are
  checked by the top-level tests.
- The unit benches of the port and configuration units run only at the
  product size.
- The mutant rows drawn in ``tu_admit`` before its bench existed still name
  ``top:drops`` as their test.
- ``stats_counters`` reads the counter rows its traffic touched and a random
  sample of about 4,000 others, not all 98,304, because reading every row
  through APB takes about 2.5 million cycles.
- The reference model places counter events only by the side rules of the
  specification. An event between the ``TABLE_CMD`` write and the status
  read that saw done may fall on either side, so a lost or doubled event near
  a clear is caught by the sum of the reads with clear, not by one read. A
  counter row written under traffic is checked only within the side bounds,
  about 20 events at line rate.
- The pins place the write of a batch entry only between the ``BATCH_CMD``
  write and the ``BATCH_STATUS`` read that shows done. The model settles a
  shaper entry at the old rates up to the end of that span and grants a rate
  increase from its start, and it splits a meter entry over every tick of
  the span, so neither check can tell where in the commit the block wrote
  the entry.
- ``batch_rates`` keeps metered beats out of the block while its commit
  runs, because the admission model cannot tell which side of
  ``batch_hold`` such a beat was metered on. The cut of a held beat between
  the old and the new meter entry is therefore not tested.
- The model cannot see a stale list entry of an idle node, so it predicts a
  tree-map entry's check from the backlog alone. The batch tests move only
  nodes that are backlogged or idle since reset.
- After a batch commit the model moves its latest admission slot of every
  beat still waiting by the length of the commit, so admission timing is
  checked loosely for beats that met a commit. The admission model does not
  see ``batch_hold`` itself.
- The reference model keeps at most 16 states per meter while colors depend
  on the tick a descriptor saw. Past that it drops states and counts them in
  its report. No test has dropped one.
- The reference model decides the descriptors still inside the block when
  the testbench learns of a table or ``TICK`` write under the old entry. A
  write under traffic can therefore give a false admission error, and the
  admission tests write between bursts. For the same reason tests that change
  strict or quantum settings under traffic pause the policy checks around the
  change.
- The reference model's DRR share limit is loose (a few quanta plus five
  maximum packets per child), so it catches gross errors only. The 1%
  accuracy is checked by the directed share tests.
- Strict priority across ports, round robin among ports and within the
  strict tier, and the timing of the port enable are not checked by the
  model.
- Rates are measured from departures on the dequeue bus, and the model
  charges a dequeue at the cycle it appears there. The model's overdraw check
  therefore allows two ticks and 32 cycles of refill, and a rate increase is
  granted over the 256 cycles before its write completes.
- Empty class decisions and squashes are not visible at the pins, so the
  count of empty decisions per packet (design-review finding 8) and squashes
  per commit (finding 10) are not checked at the top. ``shape_mixed_port``
  reports dequeues per slot instead.
- A test that opens a shaper writes 100 Gb/s with 1 MB bursts, and the model
  then leaves that node out of the DRR share checks.
- ``shape_idle_wrap`` idles for one timestamp wrap (about 8.4 million cycles
  at ``TICK`` 8) and takes close to the two-minute budget of a CI test. Four
  wraps run only in ``make test-shaping``.
- The node scheduler's RAM change and its split into ``tu_node_sched`` and
  ``tu_node_insert`` were checked by the node bench, its assertions that
  compare every merged view with a copy of the RAM contents, the top-level
  tests and the mutants, not by an equivalence proof.

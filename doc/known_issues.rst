Known issues
============

Each line is a feature not yet built, a missed target, a failing test kept in
the suite, or a weakness found by a test, a probe or by reading the design.

Features not in this release
----------------------------

- Meter bank (4,096 trTCM meters). The meter stage passes the color through
  and never polices.
- Admission thresholds and WRED (shared buffer, port, queue static, dynamic,
  WRED reasons). The stage positions and drop codes exist and never fire.
- Shaper engine (CIR and PIR buckets, timer wheel, refresh sweep). Every node
  behaves as within CIR and PIR at the top, so the excess tier is never used
  there. The node scheduler handles the shaper events, and its own bench
  drives them from a model.
- Statistics counters and the shadow batch. Their table numbers are reserved.
- The S2/S3 rule that skips a head whose committed PIR is used up by decisions
  in flight is not built, because no per-node PIR figure reaches the node
  scheduler yet.
- Group-level CIR events are accepted and ignored by the node scheduler, and
  port-level shaper events are ignored (port PIR arrives as a level).

Design weaknesses
-----------------

- The node scheduler keeps its list heads, second entries and tails (512
  groups × 3 lists) and the per-subscriber list flags in flops, about 110,000
  of them, instead of RAM as planned. These arrays are cleared by the
  initialization sweep and have no reset.
- The node scheduler was split into ``tu_node_sched`` and ``tu_node_insert``
  by moving code unchanged. The split was checked by the node bench, the
  top-level tests and the mutants that moved, not by an equivalence proof.
- A node rotation costs a decision slot, and picks made before an apply can
  run a head into debt that needs more rotations. With all packets 9,216 B and
  the minimum node quantum, only about 53% of slots send (node bench).
- ``strict_arrival_o`` of the node scheduler is combinational from its map and
  configuration RAM outputs into the port unit's hold flop.
- When the group being added to a port's strict list waits on the shaper
  wheel, S1's early pick of that port finds an empty list and wastes one slot.
- Without a credit hold while strict work waits, stale or paused entries in a
  strict list cost a few extra picks until they are popped.
- Activations take the node scheduler's insertion channel first, so shaper
  events and pause drains can wait behind a steady stream of activations.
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
- ``tu_cfg`` has no time-out on a table command. Every built table has an
  owner, so a command always ends.
- A write to a table data register in the same cycle as a table read ends is
  lost, and the entry read is kept (stated in the interface specification).
- The output bus relies on each source sending at most one descriptor per
  slot, which an assertion checks.
- No unit sets ``RegisterMux``, so the deep arrays (descriptor RAM on 256
  macros, the one-read one-write arrays on 128-entry macros) have wide
  combinational read muxes, and the free-list and descriptor RAMs fan their
  address out to 256 macros. These are the likely critical paths after
  placement.
- The behavior of the macros on a same-cycle read and write (old data) rests
  on the project's own models, because the macros' Liberty files do not state
  it.

Verification gaps
-----------------

- The queue-manager proof is bounded at 20 cycles (``make formal-qm``). The
  unbounded proof was still open after 10 minutes.
- ``tu_admit`` has no unit bench. It is tested through the top-level tests
  only.
- The unit benches of the port and configuration units run only at the
  product size.
- The reference model's DRR share limit is loose (a few quanta plus five
  maximum packets per child), so it catches gross errors only. The 1%
  accuracy is checked by the directed share tests.
- The reference model learns a table write after the block applies it, so
  tests that change strict or quantum settings under traffic pause the policy
  checks around the change. Enabling or disabling a queue while its traffic is
  in flight can give a false drop-reason error.
- Strict priority across ports, round robin among ports and within the
  strict tier, and the timing of the port enable are not checked by the
  model.
- No top-level test sets meter enable in a queue profile, and the node bench
  sends no group-level shaper events (coverage gaps listed by
  ``make coverage``).
- Timing has not been measured. Full-size synthesis (``make synth``) ran out
  of memory while other builds shared the machine. ``make pnr`` at the layout
  configuration got through synthesis (204,789 cells, 26,859 of them flops,
  and 41 macros) and was stopped in floorplanning, because at this size the
  stock flow needs several hours to route. The layout configuration must be
  cut down further, or the flow run unit by unit, to reach a routed result.

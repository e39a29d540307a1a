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
  initialization sweep and have no reset. They also make the Verilator model
  large, so the top-level testbench takes several minutes to compile.
- A node rotation costs a decision slot, and picks made before an apply can
  run a head into debt that needs more rotations. With all packets 9,216 B and
  the minimum node quantum, only about 53% of slots send (node bench).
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
- Timing has not been measured. Full-size synthesis (``make synth``) ran out
  of memory while other builds shared the machine, and ``make pnr`` has not
  been run.

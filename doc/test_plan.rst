Test plan
=========

Turin-TM is verified at the top level by one SystemVerilog testbench under
Verilator. Every run drives the product-size ``tu_tm`` from random initial
state, with assertions on, and a behavioral buffer, MAC and pause source
around it. A transaction-level reference model of the whole scheduling tree
(``tu_model`` in ``dv/model/tu_model_pkg.sv``) watches the pins and checks
every descriptor. It is written from the interface specification and never
from the RTL. Only the queue manager and the node scheduler have unit benches
of their own.

Reference model
---------------

The model is fed by the testbench monitors. It sees every accepted beat, every
descriptor on the dequeue bus, every credit return taken, every change of
``pause_i``, every successful register write and every table write that ended
with result 0. It keeps a mirror of the configuration with the reset values of
the specification, and it drops all state when ``rst_ni`` is asserted.

For each accepted beat the model predicts the outcome and the port:

- A length of 0 or above 9,216 B, or a queue number at or above 32,768, is a
  drop with reason 1. A bad queue number leaves on port 0.
- A queue whose profile has its enable bit clear is a drop with reason 2.
- Anything else is admitted, unless every descriptor is in use (reason 4).
- The color follows the drop precedence (0 green, 1 yellow, 2 and 3 red).
- The port is the group map of the subscriber map of the queue.

The model cannot see the cycle in which admission runs, so reason 4 is checked
with bounds. A drop for reason 4 is accepted only if at least 65,536
descriptors were held when the beat was taken. An admission is an error only
if, after crediting every dequeue and drop seen before the descriptor leaves,
65,536 descriptors would still have been held.

Every descriptor on the dequeue bus is checked as follows:

- It was taken and has not left before, so a descriptor is dequeued or
  discarded exactly once. With ``expect_drain`` set, ``final_check`` reports
  every descriptor still inside.
- A dequeue is the oldest admitted descriptor of its queue.
- Length, queue, handle, color, port and drop reason match the prediction.
- The credit returned to the port, less every length dequeued on it, covers
  the length. The model adds returns when they are taken and deducts lengths
  when they leave, so its count is never below the block's.
- Its class is not paused on its port for more than 16 cycles.
- No dequeue leaves more than 32 cycles after ``CONTROL`` has cleared dequeue
  enable or a port entry has cleared port enable, and no beat is taken more
  than 32 cycles after enqueue enable has been cleared.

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

Measurements
------------

The model keeps, over a window opened by ``window_start``, the bytes and
packets out per queue, subscriber, group and port, and the maximum and mean
wait (accept to dequeue) per queue. For queues under ``watch_wait`` it keeps
every wait with the bytes of its own queue ahead of it. It also counts the
dequeues that leave a queue empty, so a share test can prove that both sides
stayed backlogged over its window. Tests print their figures as ``RESULT``
lines.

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
     - every register, every built table, error responses, commands during
       initialization
     - reset values, read-back, ``pslverr`` and result codes as specified
   * - ``config_midtraffic``
     - a class quantum change and a strict-mask change on a backlogged
       subscriber
     - shares 1:1, then 1:3, then nothing to the DRR class while the strict
       class is backlogged, then 1:3, nothing lost or reordered
   * - ``tree_map``
     - subscriber-map and group-map writes for backlogged and idle nodes
     - result 2 while backlogged, later traffic of moved nodes on their new
       port, retry accepted once drained

The other top-level tests (``smoke``, ``random``, ``throughput``, ``drops``,
``one_queue_line_rate``, ``credit``, ``pause_burst``, ``reset_mid_traffic``,
``first_cycle``) run under the same model, so every check above applies to
them as well.

Coverage of the requirements
----------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Covered by
   * - One enqueue and one dequeue every 2 cycles over 200,000 64 B packets
     - ``throughput``
   * - Shaping within 1% over the rate range
     - not covered, the shaper engine is not built
   * - DRR share 1:3 with mixed packets
     - ``drr_class``, ``drr_node``
   * - Strict-priority wait
     - ``strict_wait``
   * - Every descriptor dequeued once or dropped once
     - model in every test, and the buffer model of the testbench
   * - Deficit after a visit below the head length, idle deficit zero
     - not visible at the pins; ``empty_at_visit`` checks the effect of the
       idle reset only
   * - No shaper sends beyond its bucket
     - not covered, the shaper engine is not built
   * - Free list and queue lists proved at 16 descriptors and 4 queues
     - formal run of the queue manager, outside this plan
   * - A queue empties exactly at its visit
     - ``empty_at_visit``
   * - A 9,216 B packet behind a 64 B quantum
     - ``jumbo_small_quantum``
   * - A rate change while a node is backlogged
     - not covered, the shaper engine is not built
   * - Pause asserted in the middle of a burst
     - ``pause_burst`` and the model's pause check
   * - A subscriber idle long enough to wrap the timestamps
     - not covered, no timestamped unit is built
   * - Drop reasons, color and port of discards
     - model in every test, ``drops``, ``config_regs``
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
     - ``tree_map``
   * - Reset alone, in mid-traffic, access in the first cycle after it
     - ``reset_mid_traffic``, ``first_cycle``

Design-review findings
----------------------

.. list-table::
   :header-rows: 1

   * - Finding
     - Covered by
   * - 1, WRED average frozen above its maximum
     - not covered, WRED is not in this release
   * - 2, negative node deficit forgiven on idle
     - ``drr_node``, second part
   * - 3, node deficit growing at every wheel return
     - not covered, the timer wheel is not built
   * - 4, CIR return from the middle of EX
     - not covered at the top level, the shaper engine is not built
   * - 5, parked subscriber blocking an unpaused class
     - not covered by a directed test; the model's pause and strict checks
       apply under ``pause_burst`` and ``random``
   * - 6, paused strict class starving the port
     - not covered by a directed test; the model treats a paused strict class
       as no strict work
   * - 7, credit hold against strict work
     - ``strict_wait`` (9,216 B bulk holding credit on two ports with
       simultaneous strict arrivals); the pause variant is not covered
   * - 8, class DRR rounds under shaping
     - ``jumbo_small_quantum`` covers the single empty decision; the shaped
       runs are not covered
   * - 9, node rotations with small quanta
     - ``config_regs`` (quantum range), ``drr_node`` (minimum quantum)
   * - 10, stale picks and PIR squashes
     - not covered, the shaper engine is not built
   * - 11, pause release between S4 and apply
     - ``test-node`` case ``release_race``; not covered at the top level
   * - 12, remap of an idle subscriber with a stale entry
     - ``tree_map`` (refusal while backlogged); a stale entry alone is not
       covered
   * - 13, PIR wait replacing the CIR refill
     - not covered, the shaper engine is not built. The planned test shapes a
       group to 100 Mb/s with one subscriber at CIR 10 Mb/s and PIR 20 Mb/s
       among nine at CIR 10 Mb/s and PIR 100 Mb/s, all backlogged with
       1,500 B packets, and expects the first subscriber to receive at least
       99% of its committed 10 Mb/s
   * - 14, node DRR with picks in flight
     - ``drr_node``; ``test-node`` case ``drr_one_to_three``
   * - 15, overhead in the credit count
     - ``credit`` (9,216 B pool with 9,216 B packets)
   * - 16, credit granted in the first cycle after reset
     - ``credit``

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
     - ``drops``
   * - ``c_intake_full`` (``tu_admit``)
     - a beat waiting on a full intake FIFO
     - ``drops``, ``drr_node``, ``drr_class`` and most other top-level tests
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

Results
-------

Every test above passes on the product-size top, built and run by
``make test-top`` with the fixed state seed of ``dv/tb/tb.mk``. The policy
tests measured the following figures.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - ``drr_class`` byte ratio
     - 3.00 within 1%
     - 2.9945
   * - ``drr_node`` byte ratio
     - 3.00 within 1%
     - 2.9977
   * - ``drr_node`` share of the single-jumbo subscriber
     - 0.50 within 1%
     - 0.5000
   * - ``strict_wait`` longest wait
     - 336 cycles with an empty strict queue
     - 336 cycles
   * - ``jumbo_small_quantum`` latency of a lone jumbo
     - 27 cycles (a lone 64 B packet at 25 cycles, plus one slot)
     - 27 cycles
   * - ``jumbo_small_quantum`` byte ratio
     - 3.00 within 1%
     - 3.0007
   * - ``empty_at_visit`` sibling packets between refills
     - 10
     - 10
   * - ``config_midtraffic`` ratios before, after and restored
     - 1.00, 3.00, 3.00 within 1%
     - 1.0048, 2.9987, 2.9945
   * - ``config_midtraffic`` bytes to the DRR class under strict
     - 0
     - 0

The longest strict wait sits exactly on its bound, so that test passes with
no margin.

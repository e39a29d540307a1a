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
     - APB4 slave, registers, indirect table window, class reciprocal divider
   * - ``tu_admit``
     - AXI intake FIFO, queue profiles, tree-map lookup, meter stage, descriptor
       accounting, drop reasons
   * - ``tu_qm``
     - descriptor, link, free-pointer and queue-row RAMs, row copies of the
       decisions in flight, hazards
   * - ``tu_class_sched``
     - class configuration and state per subscriber, the S4 class choice
   * - ``tu_node_sched``
     - S1 to S3, S5 commit, S6 apply, node lists and node DRR, with the
       insertion channel, table commands and tree map in ``tu_node_insert``
   * - ``tu_port``
     - byte credits, credit hold, registered pause, the output bus
   * - ``tu_ram_1rw``, ``tu_ram_1r1w``, ``tu_fifo``, ``tu_rst_sync``
     - shared cells

Initialization
--------------

After the synchronized reset each unit with state RAMs sweeps them to zero,
one entry per cycle, and then raises ``init_done_o``. The top ANDs these into
``init_done``. Intake stays closed and table commands wait until it is high.
Units without RAMs raise ``init_done_o`` in the first cycle out of reset.

Enqueue path
------------

.. list-table::
   :header-rows: 1

   * - Slot
     - Unit
     - Work
   * - E1 intake
     - admit
     - pop one beat from the intake FIFO, check length and queue, read the
       queue profile, send ``map_req`` to the node scheduler
   * - E2 meter
     - admit
     - ``map_group_i`` and ``map_port_i`` return, ``meter_req`` is sent and
       ``meter_rsp_i`` is sampled at the end of the slot
   * - E3 admission
     - admit
     - descriptor accounting, thresholds and WRED, the first drop reason
   * - E4 queue manager
     - qm
     - ``enq_valid_i`` in phase 0, free pointer, descriptor and link writes,
       row read-modify-write, ``activation_valid_o``
   * - E5 statistics
     - admit
     - ``stat_valid_o``, and ``discard_valid_o`` for a drop

``map_req_valid_o`` is a phase 0 pulse and ``map_group_i`` and ``map_port_i``
are valid from the following phase 0 until the next request. ``meter_rsp_i`` is
combinational from ``meter_req_o`` in the current top, and a meter bank that
joins later answers it within the same slot from its own pipeline.

An activation is raised only after the row write that made the queue
non-empty, so an S3 read that follows it always sees the packet.

Descriptor accounting sits in admission. A descriptor is counted in use from
admission until ``release_valid_o`` of the queue manager at apply, so the free
list never runs dry behind an admitted packet.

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

  - The queue manager pops ``pointer`` of ``DecSend``, reads the descriptor,
    writes the row, pushes the pointer on the free list, sends
    ``dequeue_valid_o`` and ``release_valid_o``, and answers every record with
    ``apply_rsp_valid_o`` and the subscriber's class backlog after the apply.
    When an enqueue appended behind ``pointer`` after the S4 link read, the
    queue manager uses the appended pointer and length as the new head.
  - The class scheduler writes the subscriber's class state as it was decided
    at S4.
  - The node scheduler charges node deficits, rotates or removes list entries
    and parks subscribers, using the backlog from ``apply_rsp_i``.

Credit
  The port unit compares ``credit_check_o.length`` with the port's credit in
  the same cycle. ``credit_charge_valid_o`` in phase 1 of S5 deducts the length
  at commit, so the next check already sees it. ``credit_hold_valid_o`` with
  the same timing holds a port that was squashed for credit. Credit is counted
  in descriptor length only, and the overhead adjustment is never part of it.

Strict arrival
  ``strict_arrival_o`` pulses in phase 0 for the port of a subscriber that
  gains unpaused strict work, in the cycle of its subscriber-level insertion,
  and ends a credit hold of that port. S1 counts the group-level insertion
  that follows as strict work of the port from the next cycle. A bulk decision
  squashed for credit while its port has strict work listed or being linked
  raises no hold, so the strict packet never waits for the bulk length.

Pause
  ``tu_port`` registers ``pause_i`` once, masks it with each port's pause
  enable and drives the result to the class and node schedulers.

Tables
------

``tu_cfg`` sends one table request at a time as a single-cycle
``table_req_valid`` with ``table_req_t``. The unit that owns the table answers
with exactly one single-cycle ``table_rsp_valid`` and ``table_rsp_t``, after
writing or reading the entry in a cycle where its RAM port is free, so no
decision sees half an entry. Units ignore table numbers they do not own. The
node scheduler also reads the strict bit of every class table write, without
answering it, and keeps its own copy of each subscriber's strict mask.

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

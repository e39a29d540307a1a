Interface specification
=======================

Turin-TM takes packet descriptors on an AXI4-Stream port, admits or drops
them, links them into 32,768 class queues and sends them to 16 MAC ports under
a four-level scheduler (class, subscriber, group, port). Packet data stays in
an external buffer. This document gives what is seen at the ports and in the
registers, and it is the reference for the testbench and the reference model.

The block has one clock, ``clk_i`` (400 MHz), and one asynchronous active-low
reset, ``rst_ni``, which is released inside the block through a two-flop
synchronizer. Every port is synchronous to ``clk_i``.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - Item
     - Product size
     - Rule
   * - Class queues
     - 32,768
     - queue = subscriber × 8 + class
   * - Classes per subscriber
     - 8
     - class = queue bits 2 to 0
   * - Subscribers
     - 4,096
     - subscriber = queue bits 14 to 3
   * - Groups
     - 512
     - subscriber-to-group map
   * - Ports
     - 16
     - group-to-port map
   * - Descriptors
     - 65,536
     - shared by all queues
   * - Packet length
     - 1 to 9,216 B
     -

Ports
-----

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s_axis_tvalid``
     - in
     - 1
     - descriptor valid
   * - ``s_axis_tready``
     - out
     - 1
     - descriptor taken when valid and ready are both high
   * - ``s_axis_tdata``
     - in
     - 128
     - descriptor, laid out below
   * - ``s_axis_tlast``
     - in
     - 1
     - ignored
   * - ``deq_valid_o``
     - out
     - 1
     - a descriptor leaves in this cycle
   * - ``deq_port_o``
     - out
     - 4
     - port of the descriptor's queue
   * - ``deq_handle_o``
     - out
     - 32
     - buffer handle as received
   * - ``deq_length_o``
     - out
     - 16
     - length in bytes as received
   * - ``deq_queue_o``
     - out
     - 16
     - queue number as received
   * - ``deq_color_o``
     - out
     - 2
     - color after metering (0 green, 1 yellow, 2 red)
   * - ``deq_discard_o``
     - out
     - 1
     - 1 for a dropped packet, 0 for a packet to transmit
   * - ``deq_reason_o``
     - out
     - 4
     - drop reason of a discard, 0 otherwise
   * - ``credit_valid_i``
     - in
     - 1
     - credit return valid
   * - ``credit_port_i``
     - in
     - 4
     - port of the return
   * - ``credit_bytes_i``
     - in
     - 16
     - bytes returned
   * - ``credit_ready_o``
     - out
     - 1
     - credit returns are taken while high
   * - ``pause_i``
     - in
     - 16 × 8
     - level pause, ``pause_i[port][class]``
   * - ``psel_i`` … ``pslverr_o``
     - 
     - 
     - APB4 slave, 12-bit address, 32-bit data, ``pprot_i`` ignored

Enqueue
-------

A descriptor is one 128-bit beat.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - buffer handle
   * - 47:32
     - length in bytes
   * - 63:48
     - queue number
   * - 65:64
     - drop precedence (0 green, 1 yellow, 2 and 3 red)
   * - 127:66
     - reserved, ignored

The block takes one beat per cycle into a four-entry FIFO and processes one
descriptor every two cycles, so a source that sends back to back sees
``s_axis_tready`` fall. ``s_axis_tready`` is low during reset and during the
initialization that follows it. A descriptor that is taken is either queued
and later dequeued exactly once, or dropped and sent back exactly once as a
discard. Descriptors are never reordered within one queue.

Admission tests a descriptor in the order below and drops it for the first
reason that applies. Reasons 3 and 5 to 9 belong to the meter bank and the
buffer thresholds, which are not in this release and never fire.

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
     - Condition
   * - 1
     - bad format
     - length 0 or above 9,216, or queue number at or above 32,768
   * - 2
     - queue disabled
     - the queue profile's enable bit is 0
   * - 3
     - policed
     - red from a meter in police mode
   * - 4
     - no descriptor
     - all 65,536 descriptors are in use
   * - 5
     - shared buffer full
     -
   * - 6
     - port limit
     -
   * - 7
     - queue static limit
     -
   * - 8
     - dynamic limit
     -
   * - 9
     - WRED
     -

A descriptor is in use from its admission until its dequeue leaves the block.
A dropped descriptor leaves as a discard on the dequeue bus with its reason,
its color, the port its queue maps to (port 0 for a bad queue number), and no
credit taken. Without a meter, the color is green for precedence 0, yellow for
1 and red for 2 and 3.

Dequeue
-------

``deq_valid_o`` is high for one cycle per descriptor. There is no ready, so
the buffer reader takes every beat. The bus carries at most one descriptor per
cycle. A dequeue (``deq_discard_o`` low) for port p leaves only when port p's
credit covers its length, and the length is deducted from that credit in the
same decision. A discard takes no credit.

Credit
------

Each port has a byte credit counter of 20 bits that is zero after reset.
A return adds ``credit_bytes_i`` to the counter of ``credit_port_i`` when
``credit_valid_i`` and ``credit_ready_o`` are both high in a cycle. The MAC
must hold a return until ``credit_ready_o`` is high. ``credit_ready_o`` is low
from the assertion of ``rst_ni`` until the counters have left their
synchronized reset, and high after that. The MAC grants its pool after reset by returning
it. A return that would take a counter past 1,048,575 saturates the counter
and sets the port's bit in the ``ERROR`` register.

Credit is counted in descriptor length only. The overhead adjustment applies
to DRR charges and shapers and never to credit. The pool of a port must be at
least 9,216 B, or a maximum-size packet can never leave.

When a port's credit does not cover the head it was about to send, the port
is held out of scheduling until its credit covers that length, until that
packet's class is paused, or until strict work arrives for the port,
whichever comes first.

Pause
-----

``pause_i[p][c]`` pauses class c on port p while it is high and its bit of
the port's pause enable is set. A paused class is skipped by the class level
without gaining quantum and keeps its deficit. Its descriptors stay queued.
No dequeue of a paused class leaves later than 16 cycles after ``pause_i``
rises and stays high. Other classes of the same subscriber and other
subscribers of the port continue. When the pause falls, the class is served
again without any enqueue being needed.

Scheduling
----------

The tree has four levels. Each queue belongs to one subscriber, each
subscriber to one group (``TableSubscriberMap``), each group to one port
(``TableGroupMap``).

Class level
  A subscriber has a strict-priority mask over its eight classes. Unpaused
  backlogged strict classes are served first, the higher class number first.
  The other classes share by deficit round robin, with a quantum per class of
  64 to 65,536 B, as written in the section on deficit round robin of the
  reference document "Priority and Fair Queueing for Mixed Traffic". Visits
  follow class order from the subscriber's round-robin pointer. A class is
  served while its deficit covers its head length, and the deficit is charged
  with the length (no overhead at this level). A class that empties has its
  deficit set to zero. After every visit the deficit of a backlogged class is
  less than its head length, and an idle class's deficit is zero.

Node levels
  At subscriber and group level a parent serves its children in three tiers,
  strict first, then committed, then excess. A child is in the strict tier
  while it has strict work, meaning an unpaused backlogged strict class below
  it or, for a child configured strict, any unpaused backlogged class. The
  strict tier is round robin by packet. The committed and excess tiers are
  deficit round robin with a quantum per child of at least 9,216 B plus the
  overhead adjustment. The child at the head is charged length plus overhead
  after each packet and moves to the tail with one more quantum when its
  deficit is no longer positive. A child that goes idle loses a positive
  deficit and keeps a negative one. Until the shaper engine is built every
  child is within its committed rate, so the excess tier stays empty.

Shaping
  The shaper engine is not in this release. When it is, a node whose PIR
  bucket turns positive again while its CIR bucket is still spent is placed
  in the excess tier, and its wheel entry is armed for the CIR refill, so it
  returns to the committed tier when CIR refills. A PIR wait never cancels the
  CIR refill.

Port level
  Ports are served round robin, ports with strict work first. A port is
  eligible while it is enabled, it has work, its credit is positive and it is
  not held.

Overlap
  Up to four decisions are in flight between the group choice and apply, and
  a node's turn is charged at apply. A child can therefore receive up to three
  packets beyond its exact DRR turn. The charge is kept, so the long-run byte
  share is exact. The reference model allows this excess and nothing more.

Strict wait
  A strict packet arriving at an idle strict queue of a port whose credit
  covers it leaves within one maximum packet of other traffic plus its own
  class backlog plus 48 cycles.

Registers
---------

The APB slave completes every access in its access phase (``pready_o`` high)
once the block is out of reset, and holds ``pready_o`` low during reset.
Writes honour ``pstrb_i`` byte by byte except where stated. An access to an
unmapped address, a write to a read-only register, and a table command with a
bad table number or index complete with ``pslverr_o`` high and change nothing.
Registers sit at word-aligned offsets, so an address with bit 1 or bit 0 set
is unmapped. Reserved bits read as zero and ignore writes. Read data is taken
in the setup phase of the transfer.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5475_0001
     - block identifier and version
   * - 0x004
     - ``SIZE0``
     - RO
     - config
     - [15:0] subscribers, [23:16] ports, [31:24] classes
   * - 0x008
     - ``SIZE1``
     - RO
     - config
     - [15:0] groups, [31:16] descriptors / 16
   * - 0x010
     - ``CONTROL``
     - RW
     - 0x3
     - [0] enqueue enable, [1] dequeue enable
   * - 0x014
     - ``OVERHEAD``
     - RW
     - 0x14
     - [7:0] signed overhead adjustment in bytes
   * - 0x018
     - ``STATUS``
     - RO
     - 0
     - [0] initialization done
   * - 0x01C
     - ``ERROR``
     - W1C
     - 0
     - [15:0] credit overflow per port
   * - 0x040
     - ``TABLE_INDEX``
     - RW
     - 0
     - [15:0] entry index
   * - 0x044
     - ``TABLE_CMD``
     - RW
     - 0
     - [3:0] table, [8] write; a write starts the command
   * - 0x048
     - ``TABLE_STATUS``
     - RO
     - 0
     - [0] busy, [1] done, [3:2] result
   * - 0x050
     - ``TABLE_DATA0``
     - RW
     - 0
     - entry bits 31:0
   * - 0x054
     - ``TABLE_DATA1``
     - RW
     - 0
     - entry bits 63:32
   * - 0x058
     - ``TABLE_DATA2``
     - RW
     - 0
     - entry bits 95:64
   * - 0x05C
     - ``TABLE_DATA3``
     - RW
     - 0
     - entry bits 127:96

With enqueue enable low, ``s_axis_tready`` stays low. With dequeue enable low,
no new decision starts and queued descriptors wait. A credit overflow in the
cycle of the ``ERROR`` write that clears its bit leaves the bit set.

Table commands
  A write to ``TABLE_CMD`` with all four strobes set starts one command on
  ``TABLE_INDEX`` and, for a write, ``TABLE_DATA0`` to ``TABLE_DATA3``.
  ``TABLE_STATUS.busy`` is high until the command ends, then ``done`` is set
  and ``result`` holds 0 (done), 1 (bad index), 2 (refused, entry in use) or 3
  (bad value). A read leaves the entry in the data registers. A write to
  ``TABLE_CMD`` while busy, or with a partial strobe, completes with
  ``pslverr_o`` and is ignored. Commands issued before initialization ends
  wait and run when it ends. Register reads and writes always complete at
  once. A written entry takes effect between two decisions, so no decision
  sees half of it.

  A table number of 7 to 15 is bad. An index is bad when it is at or above
  the table's entry count, which is the number of queues (subscribers ×
  classes), subscribers, groups or ports. The command takes ``TABLE_INDEX``
  and the data registers as they are when ``TABLE_CMD`` is written, so
  software may stage the next entry while a command runs. A data register
  write in the cycle that a read command ends is lost, and the entry read is
  kept. A class write runs about 33 cycles longer than other commands while
  the block computes the reciprocal.

.. list-table::
   :header-rows: 1

   * - Table
     - Number
     - Index
     - Entry fields
     - Reset value
   * - queue profile
     - 0
     - queue
     - threshold profile at bits 3:0, WRED profile at 7:4, meter at
       19:8, meter enable at 20, queue enable at 21
     - enabled, meter off, profiles 0
   * - class
     - 1
     - queue
     - [16:0] quantum in bytes (64 to 65,536), [17] strict, [49:24] reciprocal
       of the quantum (read only, computed by the block)
     - quantum 1,536, not strict
   * - subscriber node
     - 2
     - subscriber
     - [19:0] quantum in bytes (at least 9,216 plus overhead), [20] strict
     - quantum 16,384, not strict
   * - group node
     - 3
     - group
     - as subscriber node
     - as subscriber node
   * - subscriber map
     - 4
     - subscriber
     - [8:0] group
     - subscriber / 8
   * - group map
     - 5
     - group
     - [3:0] port
     - group mod 16
   * - port
     - 6
     - port
     - [7:0] pause enable per class, [8] port enable
     - pause enabled, port enabled
   * - reserved
     - 7 to 15
     -
     - meters 8, thresholds 9, WRED 10, shapers 11, queue counters 12, drop
       counters 13, shadow batch 14; not in this release
     -

A class write with a quantum outside 64 to 65,536, or a node write with a
quantum under 9,216 plus the current overhead, ends with result 3 and changes
nothing. A subscriber-map write for a subscriber that is backlogged or still
has an entry in any list of its group, and a group-map write for a group that
has an entry in any list of its port, end with result 2 and change nothing.
Software retries them once the node has drained and been passed over. Writes
to the other tables take effect between decisions whatever the traffic.

Reset
-----

``rst_ni`` resets the whole block. While it is low, ``s_axis_tready``,
``deq_valid_o``, ``credit_ready_o`` and ``pready_o`` are low.
``credit_ready_o`` and ``pready_o`` rise together with the synchronized
reset, two cycles after ``rst_ni`` rises, so an APB access started in the
first cycle after reset waits for them. An initialization sweep of about
32,768 cycles follows, during which ``s_axis_tready`` stays low, table
commands wait, registers answer and credit returns are taken. ``STATUS[0]``
rises when it ends. No descriptor leaves during reset or initialization.
Every queued descriptor and all credit are lost in a reset, so the buffer
owner and the MAC restart with the block.

=======================================
Korea-D2D traffic manager specification
=======================================

The traffic manager, ``kor_tm``, sits in front of the transmit side of a Korea-D2D
adapter. Two ingress ports take cells from the two halves of the switch pipeline and
two egress ports feed the adapter's two cell ports. Cells wait in one shared 128 KB
buffer, in a queue per egress port and priority, until the egress port's scheduler
sends them. Some priorities are lossless: the manager never drops their cells and asks
the pipeline to pause them instead. The others are lossy and are dropped, a whole cell
at a time, when their share of the buffer is used up. Everything runs on the adapter's
400 MHz clock with one synchronous reset.

This document specifies what can be seen at the ports and in the registers, and the
rules that the units inside follow where a test or a checker needs them.

Terms
=====

A *cell* is one AXI4-Stream packet, from its first beat to the beat with ``tlast``.
A *unit* is 128 bytes of buffer, which holds two consecutive beats of one cell. A cell
of ``L`` bytes takes ``ceil(L / 128)`` units. A *priority group* (PG) is an ingress port
and a priority, numbered ``g = 8 * port + priority``. A *queue* is an egress port and a
priority, numbered ``q = 8 * port + priority``. Priority 7 is the highest.

Build parameter
===============

==================  =======  ==============================================================
Parameter           Default  Meaning
==================  =======  ==============================================================
``PAUSE_RESPONSE``  32       Cycles the pipeline may take to honour a pause bit (1 to 255).
                             It sets the reset value of the headroom registers.
==================  =======  ==============================================================

The buffer holds 1,024 units in every build.

Ports
=====

All inputs are sampled on the rising edge of ``clk``. Byte 0 of a beat is
``tdata[7:0]``. The ingress ``tready`` outputs, the egress ``tvalid`` outputs,
``pready`` and ``pause_out`` are gated by ``rst_n`` directly.

=====================  ====  =====  =========================================================
Port                   Dir   Width  Description
=====================  ====  =====  =========================================================
``clk``                in    1      400 MHz clock
``rst_n``              in    1      Synchronous reset, active low
``s_in0_tdata``        in    512    Ingress port 0 data
``s_in0_tkeep``        in    64     Byte enables, a run of ones from bit 0
``s_in0_tlast``        in    1      Last beat of a cell
``s_in0_tvalid``       in    1      Beat offered
``s_in0_tready``       out   1      Beat accepted when high with ``tvalid``
``s_in0_tdest``        in    1      Egress port of the cell, read on its first beat
``s_in0_tuser``        in    3      Priority of the cell, read on its first beat
``s_in1_*``            in    as 0   Ingress port 1, same signals
``m_out0_tdata``       out   512    Egress port 0 data
``m_out0_tkeep``       out   64     Byte enables, a run of ones from bit 0
``m_out0_tlast``       out   1      Last beat of a cell
``m_out0_tvalid``      out   1      Beat offered
``m_out0_tready``      in    1      Beat taken when high with ``tvalid``
``m_out0_tuser``       out   3      Priority of the cell, on every beat
``m_out1_*``           out   as 0   Egress port 1, same signals
``pause_out0``         out   8      Pause request to the pipeline feeding ingress port 0, one
                                    bit per priority, level
``pause_out1``         out   8      Same for ingress port 1
``pause_in0``          in    8      Pause from the device behind egress port 0, one bit per
                                    priority, level
``pause_in1``          in    8      Same for egress port 1
``paddr``              in    12     APB3 address, byte address of a 32-bit word
``psel``               in    1      APB3 select
``penable``            in    1      APB3 enable
``pwrite``             in    1      APB3 write
``pwdata``             in    32     APB3 write data
``prdata``             out   32     APB3 read data
``pready``             out   1      APB3 ready, high outside reset (no wait states)
``pslverr``            out   1      APB3 error, for an address not in the map
``irq``                out   1      Interrupt, level, high while an enabled status bit is set
=====================  ====  =====  =========================================================

Beat rules
----------

On both sides, every beat but the last of a cell is full (``tkeep`` all ones), and the
last beat carries 1 to 64 bytes with ``tkeep`` a run of ones from bit 0. ``tdest`` and
``tuser`` are read on the first beat of a cell only, and their values on later beats are
ignored. A cell is 1 byte to ``MAX_LENGTH`` bytes long. Bytes of ``m_out*_tdata`` beyond
``tkeep`` are unspecified. An egress port keeps ``tvalid`` high and its outputs stable
until the beat is taken, as AXI4-Stream requires. On the ingress side, a beat with
``tkeep`` not a run of ones from bit 0, or a full-length beat whose ``tkeep`` is not all
ones, is taken as if ``tkeep`` counted its ones from bit 0. Such input is outside this
specification, and no test drives it.

The egress port of a cell is ``tdest`` and its priority ``tuser``. The egress port that
joins an adapter cell port has no ``tuser`` there, and it is left open.

Pause
-----

``pause_out{p}[i]`` is the XOFF state of PG ``8p + i``. The pipeline must start no new
cell of a paused priority on that port later than ``PAUSE_RESPONSE`` cycles after the
bit rises, and finishes a cell it has started. A lossy PG never asserts its bit.

``pause_in{p}[i]`` pauses queue ``8p + i``. The scheduler starts no new cell of that
queue while the bit is high and finishes the one in progress. With ``tready`` held
high, no cell of a paused queue begins at the port later than 16 cycles after its bit
rises.

Note that pause is per ingress port and priority, as in priority flow control. A
lossless priority that sends to a stalled egress port is paused at the ingress port, so
it also stops reaching the other egress port until the stall clears. Every other
priority keeps running.

Reset
=====

``rst_n`` is sampled on the rising edge of ``clk`` and must be held low for at least 2
cycles. While it is low every control
register returns to its reset value, every cell held is lost, every configuration and
counter register returns to its reset value, and the ports show:

=========================  ==============================================================
Port                       Value in reset
=========================  ==============================================================
``s_in*_tready``           0
``m_out*_tvalid``          0 (the other egress outputs are unspecified while ``tvalid``
                           is low)
``pause_out*``             all ones
``pready``                 0
``prdata``, ``pslverr``    0
``irq``                    0
=========================  ==============================================================

In the first cycle with ``rst_n`` high every port works. An ingress port accepts a beat
in that cycle, and takes it as the first beat of a cell. An APB access whose access phase
is in that cycle completes normally, also when its setup phase was in the last cycle of
reset. ``pause_out`` shows the XOFF state from that cycle on, which is all zeros after
reset.

The normal reset of the manager is shared with the pipeline interface and the adapter's
ingress. A reset of the manager alone has this outcome:

- Every cell held is lost, and every counter reads 0.
- A cell that was leaving an egress port is cut without ``tlast``. ``tvalid`` falls in
  the first cycle of reset, so the device behind the port sees the rest of the next cell
  that leaves after reset joined to it.
- A cell that was arriving is lost, and the next beat accepted after reset starts a new
  cell, even if the pipeline sends the rest of the old one. The pipeline's remaining
  beats of the old cell are taken as a cell of their own.

Buffer and storage
==================

The buffer holds 1,024 units of 128 bytes. A unit holds the two consecutive beats of one
cell that start at a byte offset that is a multiple of 128, or one beat when the cell
ends after it. The unit index is ``{bank, row}``, with four banks of 256 rows, each bank a
1,024-bit single-port RAM that does at most one access per cycle.

Beside the RAM, each unit has a record in flops:

==================  =====  ==================================================================
Field               Bits   Meaning
==================  =====  ==================================================================
``owner``           5      Source ingress port, egress port and priority of the cell: the PG
                           and queue the unit is charged to
``next``            10     Next unit of the cell
``next_meta``       8      Last flag and byte count less one of the next unit
``cell_next``       10     For the first unit of a cell in a list, the first unit of the next
                           cell of that list
``cell_next_meta``  8      Last flag and byte count less one of that unit
==================  =====  ==================================================================

The reader follows a cell one unit per cycle, so the records are readable in the cycle
they are needed. Carrying the next unit's last flag and byte count in each record keeps
the read loop to one table lookup per cycle.

There are 17 lists: 16 queues and the discard list. A list is a chain of cells, linked
from first unit to first unit, with a head, a tail, a head meta and a cell count in
flops. A list's head is always the first cell not yet started. A cell that the reader or
the discard walker has started belongs to it alone and is in no list.

At every moment each unit is in exactly one of these places: free, in a cell being
received, in a list, in a cell being read, or in a cell being freed by the discard walker.

Write side
==========

Classification and admission
----------------------------

An ingress port reads ``tdest`` and ``tuser`` on the first beat of a cell and asks for
admission in the cycle the beat is accepted. The verdict comes in the next cycle. A
lossless cell is always admitted. A lossy cell is admitted or dropped whole (see
Admission). A dropped cell is still accepted at full rate, its beats are thrown away, and
it is counted.

Units and links
---------------

An admitted cell is written one unit per two beats, or at ``tlast``. Each unit write takes
a unit from the buffer manager and charges it to the cell's PG and queue. In the cycle of
its write, the port also writes the unit's index and meta into the record of the previous
unit of the same cell, so each port writes at most one link per cycle.

When the last unit has been written, the cell goes to the queue manager with its queue,
its first unit and that unit's meta, in the cycle after the last write. That cycle is the
cell's *append* cycle. The append links the cell into the ``cell_next`` field of the
queue's tail, or makes it the head of an empty queue.

Bank choice
-----------

The buffer manager keeps a bitmap of free units and one prefetched free row per bank.
Each cycle it gives each requesting port a unit in a different bank, never in the bank
that the reader uses in that cycle, choosing among the allowed banks the one with most
free units (the lower bank on a tie, port 0 first). The read address is registered before
the cycle, so the choice depends on registered state only. A port can always be placed
while two allowed banks have a prefetched free row. A bank with no free unit gets its
prefetched row back one cycle after the first free that reaches it. Otherwise the port holds its unit and drops
``tready`` when it has no room for the next beat.

Length cut
----------

A cell is cut when a beat takes its length past ``MAX_LENGTH``, the value of the register
at the cell's first beat. The unit holding that beat is written as the last unit of the
cell, so the stored part may run up to 64 bytes past ``MAX_LENGTH``. The stored part goes
to the discard list in the append cycle, and the remaining beats of the cell are accepted
and thrown away. The cut is counted in ``CUT_CELLS``, ``PG_CUT`` and ``Q_CUT`` and sets the
cut interrupt. A dropped cell is never cut and is counted as dropped only.

Events that meet on one list
----------------------------

The queue manager computes each list's head, tail and cell count from all that happens to
it in a cycle. The reader starts at most one cell per cycle, the walker at most one, and
each port appends at most one. The reader never starts a cell of a queue in the cycle in
which that queue is relinked, because the port's scheduler offers no choice while its
flush is in progress. A relink therefore moves the queue from its registered head.

+--------------------------------------------+--------------------------------------------------+
| Events in one cycle                        | Outcome                                          |
+============================================+==================================================+
| Both ports append to one queue             | Port 0's cell is appended first, port 1's behind |
|                                            | it.                                              |
+--------------------------------------------+--------------------------------------------------+
| The reader starts a queue's head cell, and | The head moves to the next cell, the appends go  |
| one or both ports append to it, while it   | behind the tail. The count changes by the sum.   |
| holds two or more cells                    |                                                  |
+--------------------------------------------+--------------------------------------------------+
| The reader starts a queue's only cell, and | The head becomes the first appended cell         |
| one or both ports append to it             | directly, because the link being written is not  |
|                                            | yet readable. No link is written into the        |
|                                            | started cell.                                    |
+--------------------------------------------+--------------------------------------------------+
| A flush relinks a queue, and ports append  | Every cell in the queue before the cycle moves to|
| to it                                      | the discard list. The appended cells stay in the |
|                                            | queue and become its only cells.                 |
+--------------------------------------------+--------------------------------------------------+
| A relink or a cut cell joins the discard   | The joining cells go behind the tail. The walker |
| list while the walker starts its only cell | takes the started cell, and the head becomes the |
|                                            | first joining cell directly.                     |
+--------------------------------------------+--------------------------------------------------+
| A cut cell and a relink join the discard   | The relinked cells first, then port 0's cut cell,|
| list in one cycle                          | then port 1's.                                   |
+--------------------------------------------+--------------------------------------------------+

No link is ever written into a unit that is freed in the same cycle.

Flush and discard walker
------------------------

A write of 1 to bit ``p`` of ``FLUSH`` starts a flush of egress port ``p``, unless one is
already in progress on that port (then the write is ignored). While the flush is in
progress, ``STATUS`` bit ``p`` is 1 and the port's scheduler starts no cell. From the
third cycle after the write, the queue manager relinks the port's eight queues to the
discard list, one queue per cycle, priority 0 first, each in one step from its head to its
tail. The cells moved are counted in ``Q_FLUSHED`` and ``FLUSHED_CELLS``. When the last
queue has moved, the flush ends, ``STATUS`` bit ``p`` falls and the flush done interrupt
of the port is set. When both ports flush at once, port 0's relinks go first and port 1's
follow, one queue per cycle. The cell that the port is reading is in no queue, so it is finished
and sent as usual. A cell appended to a queue in or after the cycle of its relink stays
in the queue and is sent after the flush.

The discard walker frees the discard list one unit per cycle from the records alone,
with no buffer read, and charges each unit back to the PG and queue in its owner field.
``STATUS`` bit 2 is 1 while the discard list or the walker holds a unit.

Admission and accounting
========================

Counters
--------

Each unit is charged to one PG and one queue from its write until it is freed by the
reader or the walker. A unit charged to a PG goes to one of three parts of it:

- the PG's minimum, while fewer than ``PG_MIN`` units are charged there;
- the headroom, for a lossless PG whose XOFF state is set and whose minimum is full;
- the shared pool, otherwise.

A free takes a unit from the PG's headroom part first, then from its shared part, then
from its minimum part. In each cycle the frees are applied before the charges: the
reader's free, then the walker's, then port 0's charge, then port 1's. Each step sees the
result of the one before. Two frees and two charges can meet on one queue counter and on
the pool counters in one cycle.

The manager keeps:

================================  ===============================================================
Counter                           Meaning
================================  ===============================================================
``pg_used[g]``                    Units charged to PG ``g``
``pg_min_used[g]``                Of those, units in its minimum part
``pg_headroom[g]``                Of those, units in its headroom part
``pg_shared[g]``                  ``pg_used - pg_min_used - pg_headroom``
``queue_used[q]``                 Units charged to queue ``q``
``shared_used``                   Sum of ``pg_shared`` over all PGs
``headroom_used``                 Sum of ``pg_headroom`` over all PGs
``shared_size``                   ``1024 - sum(PG_MIN) - HEADROOM_POOL - RESERVE``, or 0 if that
                                  is negative
``free_shared``                   ``shared_size - shared_used``, or 0 if that is negative
================================  ===============================================================

The reserve covers what is charged to the shared pool beyond its size: the overshoot of
lossy cells admitted before a threshold was crossed, and the units of a lossless PG that
arrive between its threshold crossing and its XOFF state.

Dynamic thresholds
------------------

A threshold is alpha times ``free_shared``, with alpha set per PG and per queue as a code
``a`` from 0 to 7 standing for ``2^(a - 4)``, from 1/16 to 8. The compare is a shift:
``threshold = free_shared << (a - 4)`` for ``a`` of 4 or more, ``free_shared >> (4 - a)``
below. A queue's shared use is ``queue_used - Q_MIN``, or 0 if that is negative.

Admission uses the counters and thresholds of the previous cycle or the one before. Two
cells that ask for admission in one cycle are both checked against the same counts, and
the reserve covers that overshoot too.

Lossy cells
-----------

A cell of a lossy PG ``g`` for queue ``q`` is admitted if the shared pool is not overdrawn,
``shared_used < shared_size``, and either

- the PG's minimum is not full, ``pg_min_used[g] < PG_MIN[g]``, or
- ``pg_shared[g] < threshold(PG alpha)`` and the queue's shared use is below
  ``threshold(Q alpha)``.

Otherwise the cell is dropped and counted in ``PG_DROPPED`` and ``Q_DROPPED``, and sets the
drop interrupt. An admitted cell is stored whole even if it crosses a threshold on the way,
so the overshoot is at most one cell per port. A lossy cell is never held for accounting,
only for want of a free bank.

Lossless cells, XOFF and XON
----------------------------

A cell of a lossless PG is always admitted. The XOFF state of a lossless PG is set when its
shared part reaches its threshold and is not empty:
``pg_shared >= threshold(PG alpha)`` and ``pg_shared > 0``. It is cleared when the PG
holds no headroom units and its shared part is at least the hysteresis below the
threshold: ``pg_headroom = 0`` and ``pg_shared + PG_HYST <= threshold(PG alpha)``. A
released PG therefore always has its whole headroom for the next pause. The state of a
lossy PG is always clear. An XOFF event (counted in ``PG_XOFF``) is a cycle in which the
state rises, and ``PG_PAUSED`` counts the cycles in which it is set.

While its XOFF state is set, a lossless PG's units go to its minimum while it has room,
and then to its headroom, while ``pg_headroom < PG_HEADROOM`` and
``headroom_used < HEADROOM_POOL``. When neither has room, the headroom is *exhausted*:
the ingress port holds the unit, drops ``tready`` when it can take no more beats, and
waits until a free makes room. This blocks the other priorities of that port too. Each
time a port starts such a wait is counted in ``EXHAUST_EVENTS`` and sets the exhaust
interrupt. No lossless cell is dropped for want of room. Both ports check the pool against
the counts of the previous cycle, so ``headroom_used`` can pass ``HEADROOM_POOL`` by one
unit when both charge headroom in one cycle.

Headroom
--------

pause_out rises at most 6 cycles after the acceptance of the beat that completes the
unit whose charge takes a PG to its threshold, and the port may hold up to 2 units of
accepted beats that are not yet charged. In the worst case every cycle after that
brings a one-beat cell, which takes a whole unit, until the pipeline honours the pause,
and then a cell of the maximum length that it started just before. The headroom that a
lossless PG needs, in units, is therefore::

    H = PAUSE_RESPONSE + 8 + ceil(MAX_LENGTH / 128)

With the defaults this is 32 + 8 + 72 = 112 units. ``PG_HEADROOM`` resets to ``H`` for the
default ``MAX_LENGTH`` and ``HEADROOM_POOL`` to ``2H``. A PG given ``H`` units of headroom
and a pool that covers every PG that can be paused at once never exhausts its headroom
while its pipeline honours pause. The ``lossless`` test configures exactly ``H``.

A unit can also wait in its port after its beats are accepted, when the unit ahead of it
waits for room because its own PG's headroom is exhausted. Such a unit is charged only when
the wait ends, so its crossing is timed from the first cycle in which the port no longer
waits: pause_out rises at most 6 cycles after the later of that cycle and the acceptance of
its completing beat. The formula still holds, because the port takes no more beats than
its 2 held units while it waits.

Read side
=========

Scheduler
---------

Each egress port has a scheduler over its eight queues. A queue is *eligible* when it
holds a whole cell, its ``pause_in`` bit is low, and the port is enabled (``CTRL``) and not
being flushed. The scheduler picks the next queue from which the port starts a cell:

1. Queues marked strict (``Q_CFG`` bit 0) are served first, the highest priority first.
2. The other queues share what is left by byte-granular deficit round robin. Each has a
   signed deficit and a quantum of ``64 * weight`` bytes. The queue holding the turn keeps
   it while it is eligible and its deficit is positive at the end of a cell. Otherwise the
   turn passes to the next eligible queue with a positive deficit, in rising priority order
   from the holder, wrapping. When no eligible queue has a positive deficit, a new round
   begins: every eligible DRR queue adds its quantum times ``2^k`` to its deficit, with
   ``k`` the smallest from 0 to 8 that makes at least one of them positive. The turn then
   passes as above. After reset no queue holds the turn, every deficit is 0, and the search
   starts at priority 0.
3. Every unit read charges its bytes to the deficit of its cell's queue, so a deficit can
   go negative. A negative deficit carries over to the next round, and the queue waits
   until a round makes it positive again. A larger ``k`` stands for ``2^k`` rounds in
   which no queue could send, so shares stay in proportion to the weights.
4. A queue that holds a whole cell keeps its deficit, credit or debt alike, while its
   ``pause_in`` bit is high. A paused queue takes no part in a round, so it gains nothing
   while it waits, and a pause forgives no debt. A queue that holds no whole cell and none of
   whose cells is being read drops a positive deficit to 0 and keeps a negative one, so a
   queue whose cells arrive just in time cannot save credit between them. While the port is
   disabled or being flushed, every deficit of the port is 0.

The choice of the next cell is registered and made while the current one is read, so it
may not yet see the charge of the current cell's last unit. The holder can then send one
cell more in its turn, and the overdraw carries over in its negative deficit. Strict
queues are not charged.

Every deficit stays between -16,511 and 16,511 bytes, because a queue is named only with a
deficit of at least 0, is charged at most one unit of 128 bytes more before its cell starts and
then at most 16,383 bytes (the largest ``MAX_LENGTH``), and a round, whose ``k`` is the smallest
that works, never takes a deficit above one quantum or above the debt it made up. These values
and the largest round sum of 16,511 + 255 * 64 * 2^8 bytes fit the 24-bit signed deficit with no
overflow.

Scheduling is non-preemptive: a cell, once started, is read to its end. The order of cells
between queues is the scheduler's. A backlogged DRR queue receives its weight's share of
the bytes left by the strict queues.

Read arbiter and egress
-----------------------

The buffer does one read per cycle, shared by the two egress ports round robin. A port
takes part when it has a cell in progress or a chosen queue, and room in its output FIFO
for one more unit. A read frees its unit in the next cycle, from registers, so the record
lookup of the read does not reach the counters in the same cycle. The unit's data go to the port's output
FIFO, which splits them into one or two beats. The next address is the link of the unit
just read, or, when that unit was the last of its cell, the head of the queue that the
port's scheduler has chosen.

Each port's output FIFO holds 4 units. The reader reads a unit for a port only while
fewer than 4 units of that port are read and not yet wholly sent, so a unit is read, and
freed, no earlier than the cycle in which the last beat of the unit 4 places before it on
the same port is taken.

A port whose ``tready`` is low, or whose queues are all paused, fills its output FIFO and
then takes no reads, so the other port gets every read. A stall of one port or queue never
blocks the other port's lossy traffic or any priority that does not send to the stalled
port.

Ordering
========

Cells of one queue leave in the order of their append cycles, port 0's first when both
ports append in one cycle. Each port appends its cells in the order in which their last
beats were accepted. A cell that waits in its port for headroom is appended only after the
wait, so a later cell of the other port can pass it. The order between queues is free.
Every admitted cell leaves its egress port exactly once, whole, unless it was cut for
length or flushed. A cell of a lossless PG is never dropped, except by the length cut and
the flush.

Registers
=========

The registers sit on an APB3 slave with no wait states. An access whose address is not in
the map completes with ``pslverr`` high, reads 0 and writes nothing. That includes an
address whose bits 1:0 are not 0. Writes to read-only registers and to reserved bits are
ignored without an error, and reserved bits read 0.

A write takes effect at the end of its access cycle. The units use a configuration value
from the next cycle on. A read returns the value held during the access cycle. ``prdata``
is 0 in every cycle that is not the access cycle of a read. The register block registers
every event on entry, so a counter is updated one cycle after the unit raised the event,
and reads the new value from the cycle after that.

Access types are RO (read only), RW (read and write), WO (write only, reads 0), W1C (a 1
written to a bit clears it), WC (a counter that reads its value and is cleared by a write
of any data) and WM (a watermark that a write of any data restarts from the current value).
Every counter saturates at its largest value. A 48-bit byte counter is read as a low word
and a high word: a read of the low word also copies the high 16 bits of the same counter
into one shadow register, and a read of the high word returns the shadow, so a read of the
low word followed by the high word gives one consistent value. A write to either word
clears the whole counter. The shadow is 0 after reset, and a write leaves it as it is.

Global registers
----------------

=======  ====================  ======  ============  ==================================================
Address  Name                  Access  Reset         Description
=======  ====================  ======  ============  ==================================================
0x000    ``ID``                RO      0x4B544D47    Block identifier ("KTMG")
0x004    ``VERSION``           RO      0x00010000    Version 1.0
0x008    ``BUILD``             RO      per build     Bits 15:0 buffer units (1024), bits 23:16
                                                     ``PAUSE_RESPONSE``
0x00C    ``CTRL``              RW      0x00000003    Bit ``p``: egress port ``p`` enabled
0x010    ``FLUSH``             WO      n/a           Write 1 to bit ``p`` to flush egress port ``p``
0x014    ``STATUS``            RO      0x00000000    Bits 1:0 flush of port 0 and 1 in progress, bit 2
                                                     discard list not empty
0x018    ``MAX_LENGTH``        RW      0x00002400    Bits 13:0, maximum cell length in bytes (9,216;
                                                     0 is taken as 1)
0x01C    ``HEADROOM_POOL``     RW      2H            Bits 10:0, units (224 by default)
0x020    ``RESERVE``           RW      0x00000090    Bits 10:0, units (144, two cells of 9,216 bytes)
0x024    ``SHARED_SIZE``       RO      528           Bits 10:0, ``shared_size``
0x028    ``SHARED_USED``       RO      0             Bits 10:0, ``shared_used``
0x02C    ``HEADROOM_USED``     RO      0             Bits 10:0, ``headroom_used``
0x030    ``FREE_UNITS``        RO      1024          Bits 10:0, free units in the buffer
0x034    ``FREE_LOW``          WM      1024          Bits 10:0, lowest ``FREE_UNITS`` since the last
                                                     write or reset
0x038    ``INT_STATUS``        W1C     0             Interrupt status, see Interrupts
0x03C    ``INT_ENABLE``        RW      0             Interrupt enables, same bits
0x040    ``PAUSE_STATUS``      RO      0             Bit ``g``: XOFF state of PG ``g``
0x044    ``CUT_CELLS``         WC      0             Cells cut for length
0x048    ``FLUSHED_CELLS``     WC      0             Cells moved to the discard list by a flush
0x04C    ``EXHAUST_EVENTS``    WC      0             Headroom exhaustion waits started, both ports
0x050    ``DROPPED_CELLS``     WC      0             Lossy cells dropped by admission, both ports
=======  ====================  ======  ============  ==================================================

PG registers
------------

PG ``g`` (``g = 8 * port + priority``) has 16 words at ``0x400 + 0x40 * g``.

=======  ====================  ======  ============  ==================================================
Offset   Name                  Access  Reset         Description
=======  ====================  ======  ============  ==================================================
0x00     ``PG_CFG``            RW      0x00000040    Bit 0 lossless, bits 6:4 alpha code
0x04     ``PG_MIN``            RW      8             Bits 10:0, minimum in units
0x08     ``PG_HEADROOM``       RW      H             Bits 10:0, headroom limit in units (112 by
                                                     default)
0x0C     ``PG_HYST``           RW      8             Bits 10:0, XON hysteresis in units
0x10     ``PG_USE``            RO      0             Bits 10:0 ``pg_used``, bits 26:16 ``pg_headroom``
0x14     ``PG_WATERMARK``      WM      0             Bits 10:0, highest ``pg_used``
0x18     ``PG_CELLS``          WC      0             Cells stored (appended to a queue)
0x1C     ``PG_BYTES_LO``       WC      0             Bytes of the cells stored, bits 31:0
0x20     ``PG_BYTES_HI``       WC      0             Bits 15:0, bits 47:32 from the shadow
0x24     ``PG_DROPPED``        WC      0             Cells dropped by admission
0x28     ``PG_CUT``            WC      0             Cells cut for length
0x2C     ``PG_XOFF``           WC      0             XOFF events
0x30     ``PG_PAUSED``         WC      0             Cycles with the XOFF state set
=======  ====================  ======  ============  ==================================================

Queue registers
---------------

Queue ``q`` (``q = 8 * port + priority``) has 16 words at ``0x800 + 0x40 * q``.

=======  ====================  ======  ============  ==================================================
Offset   Name                  Access  Reset         Description
=======  ====================  ======  ============  ==================================================
0x00     ``Q_CFG``             RW      0x00000140    Bit 0 strict, bits 6:4 alpha code, bits 15:8
                                                     weight (1 to 255, 0 is taken as 1)
0x04     ``Q_MIN``             RW      0             Bits 10:0, units exempt from the queue threshold
0x08     ``Q_USE``             RO      0             Bits 10:0 ``queue_used``, bits 26:16 whole cells
                                                     waiting in the queue
0x0C     ``Q_WATERMARK``       WM      0             Bits 10:0, highest ``queue_used``
0x10     ``Q_CELLS``           WC      0             Cells stored
0x14     ``Q_BYTES_LO``        WC      0             Bytes of the cells stored, bits 31:0
0x18     ``Q_BYTES_HI``        WC      0             Bits 15:0
0x1C     ``Q_DROPPED``         WC      0             Cells dropped by admission
0x20     ``Q_CUT``             WC      0             Cells cut for length
0x24     ``Q_FLUSHED``         WC      0             Cells moved to the discard list by a flush
0x28     ``Q_SENT``            WC      0             Cells sent at the egress (counted at ``tlast``)
0x2C     ``Q_SENT_BYTES_LO``   WC      0             Bytes sent, bits 31:0
0x30     ``Q_SENT_BYTES_HI``   WC      0             Bits 15:0
=======  ====================  ======  ============  ==================================================

Offsets 0x34 to 0x3C of each PG and queue block, and every address not listed, are not in
the map. Cell counters are 32 bits wide and byte counters 48 bits. ``SHARED_SIZE`` reads
``1024 - 16 * 8 - 224 - 144 = 528`` after reset with ``PAUSE_RESPONSE`` at 32.

Configuration under traffic
---------------------------

Every configuration register can be written while traffic runs. Nothing is lost or
corrupted, and the new value acts as follows:

- ``PG_MIN``, ``HEADROOM_POOL`` and ``RESERVE`` change ``shared_size`` within 2 cycles.
  Units already charged stay in their parts until freed, even where a part is now over its
  limit.
- Alpha, hysteresis and the lossless flag act on the next admission and XOFF compare.
  A PG made lossy clears its XOFF state. Its headroom units are returned as they are freed.
- ``MAX_LENGTH`` acts on cells whose first beat comes after the write.
- A weight acts at the next round. A strict flag acts at the next decision.
- Clearing a ``CTRL`` bit stops the port's scheduler after the cell in progress. Whether the
  cell it has already chosen as the next still starts right after that one is free, so at most
  one more cell leaves. Cells keep being admitted to the port's queues.

Interrupts
----------

A bit of ``INT_STATUS`` is set by its event and stays set until software writes 1 to it.
``irq`` is high while any bit is set in both ``INT_STATUS`` and ``INT_ENABLE``. A bit
cleared in the cycle it is set stays set.

====  =============  ==========================================================
Bit   Name           Set when
====  =============  ==========================================================
0     Cut            A cell is cut for length
1     Exhaust        A port starts waiting for headroom
2     Drop           A lossy cell is dropped by admission
3     Flush done 0   A flush of egress port 0 ends
4     Flush done 1   A flush of egress port 1 ends
====  =============  ==========================================================

Collisions
----------

================================================  ===========================================
Case                                              Outcome
================================================  ===========================================
A counter is read in the cycle its increment      The read returns the old value.
lands
A counter is written in the cycle its increment   The counter becomes that increment.
lands
A watermark is written while its value moves      It restarts from the value of that cycle.
``FLUSH`` is written while that port's flush is   Ignored.
in progress
``FLUSH`` is written with both bits set           Both ports flush, each on its own.
``CTRL`` clears a port while it is flushing       The flush completes. The port stays stopped.
================================================  ===========================================

Units
=====

The block is made of these units, joined by SystemVerilog interfaces with modports
(``rtl/kor_tm_*_if.sv``). The top, ``kor_tm``, has flat ports.

==============================  ===================================================================
Module                          Job
==============================  ===================================================================
``kor_tm_ingress`` (two)        Classification, admission request, unit build, unit write and link,
                                dropped and cut cells, the append, ingress events
``kor_tm_admit``                PG and queue counters, shared and headroom pools, thresholds, the
                                lossy verdict, XOFF and XON, headroom checks (``unit_allowed``)
``kor_tm_buf_mgr``              Free bitmaps and prefetched rows per bank, bank choice for the two
                                ports, two frees per cycle, free count
``kor_tm_buffer``               Four banks of ``kor_ram_1rw`` (256 x 1,024 bits), write and read
                                muxing
``kor_tm_qmgr``                 The 17 lists, unit records, appends, cell starts, flush relinks and
                                the discard walker
``kor_tm_sched`` (two)          Strict priority and DRR over eight queues, ``pause_in``, enable and
                                flush stop
``kor_tm_read_arb``             The one read per cycle, per-port read cursors, record lookup, frees
                                by the reader, cell starts
``kor_tm_egress`` (two)         Output FIFO, unit to beats, AXI4-Stream master, egress events
``kor_tm_apb_regs``             Registers, counters, watermarks, interrupts, flush command
==============================  ===================================================================

The timing that the units agree on:

- An admission request is made in the cycle the first beat of a cell is accepted, and its
  verdict is valid in the next cycle. ``unit_allowed`` comes from registered state, so a
  port asks for a unit only when it will write it if granted, and a grant always means a
  write in that cycle.
- The read address is registered. In the cycle a unit is read, the reader looks up its
  record and charges its bytes to the scheduler. In the next cycle the data reach the
  port's FIFO and the unit is freed (``free_read``) with the owner from its record. ``unit_if.room`` counts reads already granted.
- The reader starts a queue's head cell in the cycle it takes the head as the next read
  address (``queue_if.start``). The scheduler's choice is registered, and it accounts for a
  start in the cycle it is made, so it never names a queue whose only cell has just been
  started.
- The walker frees one unit per cycle, taking cells from the discard list as the reader
  takes them from a queue.

Targets
=======

The targets below are measured by the top-level tests in ``dv/``, with the named run of
``make -C dv``. Each run prints its figure.

==============================================  ======================================================  ==============
Figure                                          Target                                                  Run
==============================================  ======================================================  ==============
Ingress rate                                    One beat per cycle per port with ``tready`` high        ``tm_rate``
                                                while the buffer has room, every cell length
Egress rate, one port alone                     One beat per cycle for 64, 65, 128, 129, 9,216          ``tm_rate``
                                                bytes and random lengths from 64, also while the
                                                walker frees a flush
Egress rate, both ports                         At least 64 bytes per cycle together for every          ``tm_rate``
                                                cell length from 64 bytes
Fairness                                        Each DRR queue within 2% of its weight share over       ``tm_fair``
                                                10,000 cells, all DRR queues of the port backlogged
Latency                                         At most 16 cycles from the acceptance of a 64-byte      ``tm_latency``
                                                cell's last beat to its first beat at the egress,
                                                empty buffer
Lossless                                        No lossless cell dropped and no ``tready`` hold         ``tm_lossless``,
                                                under 2:1 incast with the egress paused for 10,000      ``tm_lossless64``,
                                                cycles, pipeline at its full ``PAUSE_RESPONSE``,        ``tm_lossless1``
                                                headroom ``H``
Isolation                                       With one egress port stalled, or one priority           ``tm_isolation``
                                                paused, the other port keeps its full rate for its
                                                lossy traffic and every priority that does not send
                                                to the stalled port. Full rate is the rate it has
                                                while the stalled port or paused priority is idle.
Dynamic threshold                               One congested lossy queue settles within one            ``tm_threshold``
                                                maximum cell of alpha / (1 + alpha) of the shared
                                                pool
Clock                                           400 MHz at the ASAP7 slow corner, whole block,          ``make synth``,
                                                synthesis and layout                                    ``make pnr-tm``
==============================================  ======================================================  ==============

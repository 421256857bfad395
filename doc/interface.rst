=====================================
Korea-D2D link adapter specification
=====================================

The Korea-D2D adapter joins two dies over 18 physical lanes in each direction,
each lane carrying one 40-bit word per cycle of a single 400 MHz clock. The far
end is a second copy of the same adapter. Sixteen lanes carry data and two are
spares, so a failing lane can be replaced while traffic runs, and the link falls
back to eight lanes when too few healthy lanes are left. The lanes carry a
continuous stream of 320-byte flits, one every 4 cycles. Each flit holds a
header, four 64-byte payload slots, a CRC-32 and one CRC-8 check byte per lane,
so every error is charged to the lane that made it.

Client traffic enters on two 512-bit cell ports and one 64-bit control port,
all AXI4-Stream, and leaves on three matching ports at the far end. Each class
has its own credit pool at the receiver, so a stalled class never blocks the
others. The control class is served first while its token bucket allows, and
the two cell classes share the rest by deficit round robin. Lost or corrupted
flits are resent by go-back-N replay from a 32-flit replay buffer.

This document specifies everything that can be seen at the ports, on the lanes
and in the registers. Both adapters of a link must be built with the same
parameters.

Build parameters
================

========================  =========  ==================================================
Parameter                 Default    Meaning
========================  =========  ==================================================
``SPARE_EN``              1          1 builds 18 lanes with spare repair and half width.
                                     0 builds 16 lanes with reversal only.
``CTRL_EN``               1          1 builds the control class. 0 leaves it out.
``CELL_BUF_SLOTS``        128        RX buffer depth of each cell class, in 64-byte
                                     slots (a power of two, 64 to 1024).
``CTRL_BUF_SLOTS``        32         RX buffer depth of the control class, in slots
                                     (a power of two, 8 to 1024).
``DESKEW_MAX``            8          Largest lane skew, in words, that training
                                     corrects (1 to 31).
========================  =========  ==================================================

``NUM_LANES`` is 18 when ``SPARE_EN`` is 1 and 16 when it is 0. It is derived
from ``SPARE_EN`` and cannot be set on its own.

With ``SPARE_EN`` at 0 the map does not change after training. A lane
that fails training takes the link down, threshold events are reported but
start no repair, and no MAP_REQ is ever sent.

With ``CTRL_EN`` at 0 the control ports stay on the block. ``s_ctrl_tready`` is
held low, ``m_ctrl_tvalid`` and every other ``m_ctrl`` output are held at 0, and
``m_ctrl_tready`` is ignored. The control credit count is sent as 0, and the
control byte and error counters read 0.

Ports
=====

Lane ``i`` of a PHY bus is bits ``[40i+39:40i]``. Byte 0 of a stream beat is
``tdata[7:0]``. All inputs are sampled on the rising edge of ``clk``. The
ingress ``tready`` outputs, the egress ``tvalid`` outputs and ``pready`` are
gated by ``rst_n`` directly. ``prdata`` and ``pslverr`` are decoded from the
APB inputs within the access phase. Every other output is driven from flops.

================================  =====  ===============  ==========================================
Port                              Dir    Width            Description
================================  =====  ===============  ==========================================
``clk``                           in     1                400 MHz clock for the whole adapter.
``rst_n``                         in     1                Synchronous reset, active low.
``s_cell0_tdata``                 in     512              Cell port 0 ingress data.
``s_cell0_tkeep``                 in     64               Byte enables, a run of ones from bit 0.
``s_cell0_tlast``                 in     1                Last beat of a cell.
``s_cell0_tvalid``                in     1                Beat offered.
``s_cell0_tready``                out    1                Beat accepted when high with tvalid.
``s_cell1_*``                     in     as cell 0        Cell port 1 ingress, same signals.
``s_ctrl_tdata``                  in     64               Control ingress data.
``s_ctrl_tkeep``                  in     8                Byte enables.
``s_ctrl_tlast``                  in     1                Last beat of a message.
``s_ctrl_tvalid``                 in     1                Beat offered.
``s_ctrl_tready``                 out    1                Beat accepted. Held low when ``CTRL_EN``
                                                          is 0.
``m_cell0_tdata``                 out    512              Cell port 0 egress data.
``m_cell0_tkeep``                 out    64               Byte enables, a run of ones from bit 0.
``m_cell0_tlast``                 out    1                Last beat of a cell.
``m_cell0_tuser``                 out    1                On a tlast beat, marks a cell cut short by
                                                          a cold restart.
``m_cell0_tvalid``                out    1                Beat offered.
``m_cell0_tready``                in     1                Client accepts the beat.
``m_cell1_*``                     out    as cell 0        Cell port 1 egress, same signals.
``m_ctrl_tdata``                  out    64               Control egress data.
``m_ctrl_tkeep``                  out    8                Byte enables.
``m_ctrl_tlast``                  out    1                Last beat of a message.
``m_ctrl_tuser``                  out    1                As ``m_cell0_tuser``.
``m_ctrl_tvalid``                 out    1                Beat offered. Held low when ``CTRL_EN``
                                                          is 0.
``m_ctrl_tready``                 in     1                Client accepts the beat.
``phy_tx_data``                   out    NUM_LANES*40     One word per TX physical lane per cycle.
``phy_rx_data``                   in     NUM_LANES*40     One word per RX physical lane per cycle.
                                                          Words arrive whole, with whole-word skew.
``phy_rx_lock``                   in     NUM_LANES        Per-lane lock of the PHY receiver.
``paddr``                         in     12               APB3 byte address.
``psel``                          in     1                APB3 select.
``penable``                       in     1                APB3 access phase.
``pwrite``                        in     1                APB3 write.
``pwdata``                        in     32               APB3 write data.
``prdata``                        out    32               APB3 read data, 0 outside the access
                                                          phase of a read.
``pready``                        out    1                Low while ``rst_n`` is low and high
                                                          otherwise (no wait states).
``pslverr``                       out    1                Error on an unmapped or unaligned
                                                          address.
``irq``                           out    1                Level interrupt, see Interrupts.
================================  =====  ===============  ==========================================

Clock and reset
===============

The adapter has one clock and one synchronous reset. A reset is taken at every
rising edge of ``clk`` at which ``rst_n`` is low, and every piece of control
state returns to the value given in this document. Nothing depends on the state
of the flops at power-up.

While ``rst_n`` is low no port accepts a transfer. ``s_*_tready``,
``m_*_tvalid`` and ``pready`` are low in every cycle in which ``rst_n`` is low,
also in the cycle before the first rising edge that samples it. From that edge
on, ``phy_tx_data`` is all zeros and every other control output (``tready``,
``tvalid``, ``tlast``, ``tuser``, ``pready``, ``pslverr`` and ``irq``) holds its
reset value. The data fields of an egress port (``tdata`` and ``tkeep``) are
not reset and may be unknown until the port's first beat, as usual for a
stream whose ``tvalid`` is low.

We call the first cycle after reset the cycle that follows the last rising edge
at which ``rst_n`` was sampled low. An access in that cycle sees the following.

* Every ingress port raises ``tready``, because it holds no beat. A beat
  accepted then waits at the ingress and is delivered once, after the link
  comes up.
* An egress port has nothing to deliver, so its ``tvalid`` is low.
* ``pready`` is high. A read returns the reset value of the register and a
  write takes effect.
* The TX starts training, and the RX waits for lock.

Reset of one adapter
--------------------

The two adapters of a link are reset separately, and each can be reset while the
other carries traffic. The adapter that was reset loses everything it held. Its
ingress queues, replay buffer, RX buffers, counters, failed masks and maps all
return to their reset values, and a cell that was leaving one of its egress
ports when the reset came is abandoned without a closing beat, because its
client is expected to be reset with it. After the reset it trains as a cold
side.

The partner sees the reset this way. While the reset lasts it receives all-zero
words, which fail every lane check, so its flits are rejected. The errors go to
the lifetime counts and the multi-lane count, and not to a repair window. As
soon as the reset side sends training sets, the partner sees them in flit mode
and starts a warm retrain at its next flit boundary (see Retrain). During
training it sees the cold flag in the partner's sets, so both sides flush their
link layer (see Cold restart) and the link comes back with sequence numbers and
credits restarted. The partner raises the partner cold restart interrupt. Its
failed mask is kept, while the side that was reset starts from an empty mask and
finds dead lanes again at training. If the reset lasts longer than
``RETRAIN_LIMIT`` flits, the partner may start its retrain earlier on the
rejected-flit count, with the same outcome.

Client ports
============

Ingress
-------

A cell is the run of bytes from the beat after a ``tlast`` beat up to and
including the next ``tlast`` beat. It can have any length from one byte up. The
bytes of a beat are the leading run of ones in ``tkeep``, counted from byte 0,
and every beat but the ``tlast`` one is expected to be full. A control message
follows the same rules on the 64-bit control port.

Beats that break these rules are still taken, do not stall the port, and are
repaired as shown below. Each such beat adds one to the error counter of its
port (``ING_ERR0``, ``ING_ERR1`` or ``ING_ERR2``) and sets the ingress error
interrupt, however many rules it breaks. On a cell port the unit finds the error
when the beat leaves the port register, which is the cycle after its handshake
unless the queue is full. Both registers then show it from the fourth cycle
after the handshake. On the control port they show it from the third cycle
after the handshake.

==============================================  ================================================
Ingress beat                                    What is carried
==============================================  ================================================
``tkeep`` all zero                              Nothing. The beat is dropped and its ``tlast``
                                                is ignored, so the cell goes on.
``tkeep`` not a run of ones from bit 0          The leading run of ones. Bytes from the first
                                                zero of ``tkeep`` on are dropped.
Run shorter than the beat, ``tlast`` low        All bytes of the run. The cell goes on with the
                                                next beat.
==============================================  ================================================

A cell ingress holds up to 3 beats in front of its packer, in a port register
and a 2-beat queue behind it. Outside reset, ``s_cell0_tready`` and
``s_cell1_tready`` are high exactly when fewer than 3 beats are held, also while
the link is down. The control ingress has a 2-beat queue only, and
``s_ctrl_tready`` is high exactly when that queue is not full. A port held back
because the link is down or the class has no credit simply keeps ``tready`` low
once the ingress and the packer behind it are full.

A cell slot is offered to the arbiter three cycles after the handshake of the
last beat it holds, and a control slot two cycles after. The extra cycle on the
cell ports is the port register, placed because decoding 64 bits of ``tkeep``
does not fit behind the port's input delay.

Egress
------

Every cell leaves its egress port starting at byte 0 of a beat. Each beat
carries up to 64 bytes (8 on the control port), ``tkeep`` is a run of ones from
bit 0, and every beat but the ``tlast`` one is full. A 150-byte cell therefore
leaves as beats of 64, 64 and 22 bytes, whatever slots it was carried in.
``tuser`` is 0 on every beat except the closing beat of a truncated cell.

A cell is truncated only by a cold restart. The cell that was open in the
class stream at the flush point is closed before any byte received after the
flush is delivered. Its closing beat has ``tlast`` and ``tuser`` high and holds
the bytes of the cell that were received but not yet delivered. When none are
left, the closing beat has ``tkeep`` all zero and carries no byte. The bytes of
a truncated cell are always a prefix of the cell that was sent.

Flit format
===========

A flit is four beats of 16 logical lanes by 40 bits, 320 bytes in all. Each
logical lane's share of a flit is its four words. It holds 19 content bytes and
a CRC-8 check byte in bits ``[39:32]`` of the beat 3 word. The 304 content bytes
of the flit are laid out as follows.

==============  ==================================================================
Content bytes   Field
==============  ==================================================================
0 to 43         Header
44 to 299       Payload. Slot ``k`` (0 to 3) is bytes ``44+64k`` to ``107+64k``,
                slot byte 0 first.
300 to 303      CRC-32, least significant byte first
==============  ==================================================================

Byte-to-lane mapping
--------------------

In beats 0 to 2, content byte ``80b + k`` is bits ``[8k+7:8k]`` of the 640-bit
beat ``b``. Logical lane ``l`` therefore holds bytes ``80b+5l`` to ``80b+5l+4``,
least significant byte in bits ``[7:0]``. In beat 3, bits ``[31:0]`` of lane
``l`` hold content bytes ``240+4l`` to ``243+4l`` in the same order, and bits
``[39:32]`` hold its check byte.

For example, content byte 123 is in beat 1 (``123 = 80 + 43``), lane 8 (``43 =
5*8 + 3``), bits ``[31:24]``. Content byte 301 is in beat 3, lane 15, bits
``[15:8]``. The 19 content bytes of lane ``l``, in the order the check byte
covers them, are ``5l`` to ``5l+4``, ``80+5l`` to ``84+5l``, ``160+5l`` to
``164+5l`` and ``240+4l`` to ``243+4l``.

Header
------

A field that spans several bytes is little-endian, so bit ``i`` of a field that
starts at byte ``s`` is bit ``i mod 8`` of byte ``s + i/8``. Reserved bits are
sent as 0 and ignored on receipt.

===========  ===========================================================================
Bytes        Field
===========  ===========================================================================
0 to 9       Link record, copy A (logical lanes 0 and 1 of beat 0)
10           Bit 0 is the flit kind, 1 for DATA and 0 for NOP. Bits 7 to 1 are reserved.
11           Sequence number (8 bits). Sent as 0 in a NOP and ignored there.
12           Epoch, the replay epoch the sender last honoured (8 bits)
13           Reserved
14 to 15     Low 16 bits of the TX flit counter
16 to 23     Sideband message (64 bits)
24 to 31     Slot descriptors. Descriptor ``k`` is bytes ``24+2k`` to ``25+2k``.
32 to 33     Reserved
34 to 43     Link record, copy B, identical to copy A (logical lanes 6, 7 and 8 of beat 0)
===========  ===========================================================================

A NOP carries no sequence number and no payload. Its descriptors and payload
bytes are all zero, and it is not stored for replay. A DATA flit takes the
next sequence number and can have empty slots. The header of every flit, the
record and the sideband message included, is built when the flit is sent, so a
replayed flit carries fresh acks and credits.

Link record
-----------

The link record is a 64-bit field word in bytes 0 to 7, followed by its CRC-16
in bytes 8 and 9, least significant byte first. It carries what the reverse
direction needs to keep running, and it is repeated on two groups of lanes so
that one dead lane cannot stop it.

=========  =============================================================
Bits       Field
=========  =============================================================
7:0        ``ack``: the last sequence number received in order (255 after
           reset and after a flush, meaning none)
8          ``nak``
9          ``map_ack_valid``
13:10      ``map_ack_id``
15:14      Reserved
23:16      ``nak_epoch``
35:24      Credit return count of cell 0 (12 bits, cumulative)
47:36      Credit return count of cell 1
59:48      Credit return count of control
63:60      Reserved
=========  =============================================================

The CRC-16 is CRC-16/X-25 (polynomial 0x1021, initial value 0xFFFF, input and
output reflected, final XOR 0xFFFF) over bytes 0 to 7. Its check value over the
ASCII string ``123456789`` is 0x906E.

In an accepted flit the receiver takes copy A. A rejected flit is ignored except
for its link record. The receiver takes copy A when its CRC-16 passes and the
check bytes of logical lanes 0 and 1 pass, or else copy B when its CRC-16 passes
and the check bytes of logical lanes 6, 7 and 8 pass. Only ``ack``, ``nak``,
``nak_epoch``, the credit counts and the map acknowledgement are taken from a
record. No record is taken from anything received outside flit mode.

Slot descriptor
---------------

=========  ==============================================================
Bits       Field
=========  ==============================================================
0          ``valid``
2:1        Class: 0 cell 0, 1 cell 1, 2 control, 3 reserved
3          ``end``: a cell or message ends in this slot
9:4        Byte count minus one (count 1 to 64)
15:10      End position, the slot byte index of the last byte of the ending
           cell when ``end`` is 1, free when ``end`` is 0
=========  ==============================================================

An empty slot has an all-zero descriptor. Slot bytes beyond the count are sent
as zero. A valid slot of class 3, or of class 2 in a build without the control
class, is dropped by the receiver.

Sideband message
----------------

=========  ==============================================================
Bits       Field
=========  ==============================================================
3:0        Type: 0 NONE, 1 MAP_REQ, others reserved and ignored
7:4        Request id
25:8       Failed mask (18 bits, TX physical numbering of the direction
           being repaired)
26         Width: 1 for half width
31:27      Reserved
47:32      Switch flit ``N``: low 16 bits of the flit number
63:48      Reserved
=========  ==============================================================

The sideband message is read only from accepted flits.

Checks
------

The flit CRC is CRC-32 exactly as ``zlib.crc32`` computes it over content
bytes 0 to 299 (polynomial 0x04C11DB7 reflected, initial value and final XOR
0xFFFFFFFF). Its check value over ``123456789`` is 0xCBF43926.

The check byte of a lane share is CRC-8/AUTOSAR over the lane's 19 content
bytes in the order given above: polynomial 0x2F, initial value 0xFF, bits
processed most significant first with no reflection, final XOR 0xFF. Its check
value over ``123456789`` is 0xDF. An all-zero share fails, because the check
byte of 19 zero bytes is 0x2D. Training sets use the same check byte.

A flit is accepted only if its CRC-32 matches and the check bytes of all 16
logical lanes pass.

Worked example
--------------

Take a DATA flit with sequence number 5, flit number 0x0123, epoch 0 and no
sideband message. Its link record acknowledges sequence number 0x11 with no
NAK and returns credit counts 0x0A0, 0x095 and 0x020. Slot 0 holds 64 bytes of
cell 0 with no cell end. Slot 1 holds 64 more bytes of cell 0, and a cell ends
at slot byte 35, so slot bytes 36 to 63 begin the next cell. Slots 2 and 3 are
empty. The payload bytes count up from 0x00 at content byte 44.

The record field word is 0x0020_0950_A000_0011 and its CRC-16 is 0xD94B, so
the record bytes are ``11 00 00 a0 50 09 20 00 4b d9``. Descriptor 0 is 0x03F1
and descriptor 1 is 0x8FF9. The 44 header bytes are::

  11 00 00 a0 50 09 20 00 4b d9 01 05 00 00 23 01 00 00 00 00 00 00
  00 00 f1 03 f9 8f 00 00 00 00 00 00 11 00 00 a0 50 09 20 00 4b d9

The CRC-32 over content bytes 0 to 299 is 0xECD07FB5. Some lane words, as
40-bit hexadecimal values:

============  ==============  ==============  ==============  ==============
Logical lane  Beat 0          Beat 1          Beat 2          Beat 3
============  ==============  ==============  ==============  ==============
0             0x50A0000011    0x2827262524    0x7877767574    0xB700000000
1             0xD94B002009    0x2D2C2B2A29    0x7D7C7B7A79    0xB400000000
2             0x2300000501    0x3231302F2E    0x0000007F7E    0x1E00000000
8             0x00D94B0020    0x504F4E4D4C    0x0000000000    0x0000000000
15            0x232221201F    0x737271706F    0x0000000000    0x10ECD07FB5
============  ==============  ==============  ==============  ==============

The check bytes of lanes 0, 1, 2, 8 and 15 are 0xB7, 0xB4, 0x1E, 0x00 and 0x10.

Cells and messages in slots
===========================

Each cell class is carried as a byte stream. A slot carries the next 1 to 64
bytes of its class and at most one cell end, and its descriptor gives the byte
count and, when a cell ends in it, the position of the last byte of that cell.
Bytes after the end position belong to the next cell of the class. Slots of
one class are delivered in the order they appear on the link, which is slot
index order within a flit and sequence number order across flits.

The cell packer at each cell ingress builds slots by these rules.

* A slot fills up to 64 bytes, across cell boundaries.
* When a slot already holds a cell end and the next cell would also end inside
  it, the slot closes right after the first end.
* A part-filled slot is closed only when nothing more can join it soon. That
  is the case when the ingress of the port holds no beat, the port's
  ``tvalid`` was low in the previous cycle, and no closed slot of the class is
  still waiting to be sent. A beat that arrives in the closing cycle starts the
  next slot.

For cells of 64 bytes or more every slot is full, except at a pause in the
traffic. A source that drops ``tvalid`` for a cycle or more in the middle of a
cell can therefore cause a part-filled slot, while a source that offers beats
back to back never does. With 65-byte cells sent back to back, the first slot
holds bytes 0 to 63 of the first cell, and slot ``k`` (for ``k`` from 1 to 64)
holds the end of a cell at position ``k - 1`` followed by the head of the next
cell. Slot 64 ends on a cell boundary and the pattern repeats.

Short cells are where the two ends rule matters. Three 20-byte cells waiting
together give three slots of 20 bytes each, because the second cell would end
inside the first slot, so that slot closes after its byte 19. A 40-byte cell
followed by a 100-byte cell gives a full first slot with an end at position 39
and 24 bytes of the second cell after it.

The control class is message based. A control slot holds one message, or a
64-byte part of a longer one, and closes at ``tlast`` or when it holds 64 bytes.
Its ``end`` bit is set exactly when it holds the last byte of the message, and
then its end position is the count minus one. A control slot does not hold bytes
of two messages.

Classes, arbitration and credits
================================

The three classes are cell 0 (class 0), cell 1 (class 1) and control (class 2).
Each class has a separate ingress queue, RX buffer at the far end and credit
pool counted in slots. Keeping a small, high-priority control class
apart from best-effort data follows the control data service of *White Rabbit:
a next generation synchronization and control network for large distributed
systems*, section White Rabbit, Data Distribution, "Control Data".

Arbitration
-----------

The arbiter hands at most one slot per cycle into the flit being assembled,
just in time for the flit's hand-off, so a control slot does not wait behind a
flit that was filled early. A class is eligible when it has a slot ready and at
least one credit.

The control class has strict priority while its token bucket holds 64 bytes or
more. The bucket counts in units of 1/256 byte and is empty after reset. Every
cycle it gains ``BUCKET_RATE`` units, up to ``BUCKET_DEPTH * 256``, also while
the link is down. Every control slot sent takes 64 bytes (16,384 units) from
it, whatever the slot holds, because that is what the slot takes from the link.
In a cycle that sends a control slot, the bucket becomes its level plus that
cycle's refill less 16,384 units, or zero if that is negative, and the cap of
``BUCKET_DEPTH * 256`` is applied to that result, so the slot is paid before
the cap binds. At a ``BUCKET_DEPTH`` of 64 and the default rate, control
therefore takes one slot in 9 of a saturated link, because the bucket holds
2,048 units after each control slot, is full again 7 cycles later, and the
priority test below adds one cycle. A flush leaves the bucket as it is. Without
tokens, control is served only in a slot that neither cell class can use.

The priority test is made one cycle ahead and leaves out that cycle's refill.
Control has priority for the slot offered in cycle ``t + 1`` when the bucket
level at the start of cycle ``t``, less 64 bytes if a control slot is taken in
cycle ``t``, is at least 64 bytes. A ``BUCKET_DEPTH`` below 64 therefore never
gives control priority.

The two cell classes share the remaining slots by deficit round robin. The
quantum of cell class ``n`` is ``WEIGHTn * 64`` bytes, and every slot a cell
class sends takes 64 bytes from its own deficit whatever its fill, so short
cells cannot claim extra slots. A cell class is backlogged while it has at
least one credit and either has a slot ready or had ``tvalid`` high on its port
in the previous cycle. The class with the turn keeps it while it is backlogged
and its deficit is positive. The turn then passes to the other class if that
class is backlogged, and its deficit grows by its quantum. Otherwise the same
class starts a new turn with a fresh quantum. Cell 0 has the first turn after
reset.

A saturated class is sometimes without a ready slot for a cycle, for example
while its packer closes a slot at a cell end. It keeps its turn and its deficit
through such a bubble, and the other cell class may send in that slot. The
slot is charged to the other class's deficit, which can go negative and is
held at -256 slots at the lowest, so the debt is repaid in its next turn. The
offer goes to the class with the turn while its deficit is positive, and
otherwise to either cell class with a slot ready, so no slot is left empty
while a cell class could use it. As an example, at weights 1:4 cell 0 may send
in a bubble of cell 1 and go to a deficit of -1 slot. Its next quantum of one
slot only repays that, and the turn passes straight back to cell 1.

The deficit of a class, debt included, is cleared whenever it is not
backlogged, so a blocked class cannot save up a burst. A class whose credits
never return therefore leaves the other cell class the full link. With both
cell classes backlogged, cell class ``n`` receives the fraction
``WEIGHTn / (WEIGHT0 + WEIGHT1)`` of the slots that control does not take.

Credits
-------

Credits are cumulative. Each receiver keeps, per class, a 12-bit count of the
slots freed since link-up. The count starts at the free space of the class
buffer (its depth less the slots it still holds), grows by one when a slot is
read out of the buffer RAM, and wraps modulo 4096. All three counts go in every
header, in both record copies, so a lost flit loses no credit and credit
returns need no credit themselves.

The transmitter keeps the last count it received per class and counts the slots
it has sent since link-up. Its available credit is
``(last count - slots sent) mod 4096``. Both start at 0 at link-up, so no slot
is sent before the first usable record arrives. A DATA slot sent for the first
time takes one credit of its class, and a replayed slot takes none. A received
count that would give more available credit than the partner's buffer depth
(``CELL_BUF_SLOTS`` or ``CTRL_BUF_SLOTS``) is ignored, so the available credit
stays as it was, and is a credit protocol error.

As an example, with the default depths a freshly trained link sends counts of
128, 128 and 32 in its first headers. After the transmitter has sent 100 slots
of cell 0 and the receiver has read out 60 of them, the receiver sends 188 and
the transmitter sees 88 credits for cell 0.

Link retry
==========

Hand-off and sequence numbers
-----------------------------

The slots of the next flit are gathered in a holding register, one per cycle.
Once per flit period the retry unit hands the flit to the packer and decides
its kind in that cycle. It is a DATA flit when the link layer is ready (both
our TX and our RX are in flit mode), the holding register has at least one
valid slot, and the replay buffer is not full. Otherwise a NOP is sent and the
assembled flit waits. The flit's beat 0 appears on ``phy_tx_data`` two cycles
after its hand-off and beat 3 five cycles after.

A DATA flit takes the next 8-bit sequence number and the replay buffer entry
``seq mod 32``. The entry holds its four slots and descriptors and is written in
the four cycles after the hand-off. The TX keeps ``next_seq`` and ``oldest``
(the oldest unacknowledged flit), both 0 after reset and after a flush. The
buffer is full when ``next_seq - oldest`` (mod 256) is 32.

Acks
----

The RX keeps ``expected``, 0 after reset and after a flush, and sends
``ack = expected - 1`` (mod 256) in every header. An ack ``a`` is valid when
``(a - (oldest - 1)) mod 256 <= (next_seq - oldest) mod 256``. A valid ack
frees entries ``oldest`` to ``a`` in the cycle it takes effect, and ``oldest``
becomes ``a + 1``. An ack outside that range is ignored, so it frees nothing
and starts no rewind, and it is a retry protocol error. Acks
and NAKs are read from every usable record, which includes duplicates, NOPs and
the records of rejected flits.

We call the time from a DATA flit's hand-off to the cycle its ack takes effect
the round trip. With 32 entries and a flit every 4 cycles, the link runs
without a stall for any round trip up to 128 cycles (256 at half width). The
round trip at a channel delay of ``D`` cycles each way is at most
``24 + 2D + w`` cycles, where ``w`` (0 to 3) is the wait of the acknowledging
flit for the next hand-off of the reverse direction. The 24 cycles are made of
two passes through the stages below. Each figure in the table is an upper
bound. A design can take fewer cycles in a stage (the CRC-32 verdict, for
example, can come one cycle after beat 3), and it then only gains margin, so
tests check the bound and never an exact stage timing.

=============================================================  ======
Stage                                                          Cycles
=============================================================  ======
Hand-off to beat 0 on ``phy_tx_data``                          2
Beats 1 to 3                                                   3
PHY register and deskew (no skew)                              2
Lane checks and RX remap                                       2
CRC-32 verdict                                                 2
Sequence check, or ack taking effect at the TX                 1
=============================================================  ======

Receiving
---------

An accepted DATA flit whose sequence number equals ``expected`` is taken in. Its
valid slots are delivered in slot order and ``expected`` grows by one. For a
DATA flit with sequence number ``s``, ``(s - expected) mod 256`` from 1 to 127
means newer and from 128 to 255 means older. An older flit is a duplicate and is
dropped silently. A newer flit is a loss, and so is a rejected flit in flit
mode. An accepted DATA flit with ``(s - expected) mod 256`` from 32 to 223
cannot come from a 32-entry buffer, whether it is ahead or behind, and is a
retry protocol error. It is still handled as newer or older by the rule above.

NAK epochs
----------

Epochs are 8 bits and start at 0 after reset and after a flush. On a loss, an
RX that is not already waiting adds one to its ``nak_epoch``, sets ``nak``, and
waits. While it waits every header carries ``nak = 1``, the current
``nak_epoch`` and ``ack = expected - 1``. The wait ends when the expected flit
is taken in, and ``nak`` then returns to 0.

The TX rewinds to ``ack + 1`` when it sees ``nak = 1`` with a ``nak_epoch``
different from the last one it honoured, and only once per epoch. It
stamps the new epoch in byte 12 from the first DATA flit it sends after the
rewind, which is the first replayed flit when there is one. NOPs sent before
that DATA flit keep the previous epoch, because the replay buffer needs a few
cycles to read the first flit back and a NOP stamped with the new epoch would
make the RX ask again.

A waiting RX asks again, by adding one to ``nak_epoch``, in two cases.

* It accepts a flit stamped with the current ``nak_epoch`` that is not the
  expected DATA flit, a NOP or a duplicate included. The replay has then
  started and lost the expected flit.
* ``REPLAY_TIMEOUT`` cycles (default 256) pass after its last request without
  the expected flit.

Every new epoch adds one to ``NAKS``. When the lost flit was a NOP on an idle
link there is nothing to resend, so the RX keeps waiting and asks again every
``REPLAY_TIMEOUT`` cycles until the next DATA flit arrives. This costs nothing
but counts.

Rewinds
-------

The TX rewinds, and resends from the flit given, in these cases.

+------------------------------------------------+------------------------------+
| Cause                                          | Resends from                 |
+================================================+==============================+
| NAK with a new epoch                           | ``ack + 1`` of that record   |
+------------------------------------------------+------------------------------+
| Map change on the TX side, at the switch flit  | ``oldest``                   |
| or, for a late request of the same width, at   |                              |
| the flit where A applies it                    |                              |
+------------------------------------------------+------------------------------+
| End of a warm retrain                          | ``oldest``                   |
+------------------------------------------------+------------------------------+
| No ack progress for ``2 * REPLAY_TIMEOUT``     | ``oldest``                   |
| cycles while flits are unacknowledged          |                              |
+------------------------------------------------+------------------------------+

Replayed flits are DATA flits with their stored sequence numbers, slots and
descriptors, and with a fresh header and CRC. After the last unacknowledged
flit has been resent, new flits follow. Every rewind adds one to ``REPLAYS``,
also one that finds nothing to resend. The sequence number of a replayed flit
is fixed when its read-back starts. If an ack or another rewind arrives while
it is read back, the flit is still sent, and the RX handles it by the usual
rules, at worst as a duplicate.

A replayed flit must first be read back from the replay buffer, and a DATA flit
handed off just before the rewind must first be written into it. Up to two NOPs
can therefore be sent between a rewind and the first replayed flit. If an ack
frees flits that the replay has not resent yet, the replay skips them and goes
on from the new ``oldest``.

Both timers count only while the link layer is ready. The TX timer restarts
from zero when an ack frees a flit, at every rewind, and in every cycle in
which no flit is unacknowledged. The RX timer restarts at every request.

Lanes
=====

Map function
------------

Both ends compute the lane maps from the same two inputs: a failed mask (18
bits, in the TX side's physical numbering) and a width flag. Only the mask,
the width and the switch point travel between the ends.

* At full width, logical lanes 0 to 15 go in order to the 16 lowest-numbered
  healthy physical lanes.
* At half width the halves are physical lanes 0 to 8 and 9 to 17. The half with
  more healthy lanes is chosen, the lower one on a tie. Logical lanes ``l`` and
  ``l + 8`` (``l`` from 0 to 7) both go to the ``l``-th healthy lane of that
  half.
* A TX physical lane that carries no logical lane sends a copy of what the lane
  carrying logical lane 0 sends in the same cycle, so its check byte stays valid
  and the far end can keep measuring its error rate.
* The RX map is the TX map composed with the reversal found at training. RX
  physical lane ``q`` carries TX physical lane ``NUM_LANES - 1 - q`` when the
  link is reversed and lane ``q`` otherwise.

Every map is a permutation of the lanes in use and changes only on a flit
boundary.

===================  =====  ==========================================================
Failed mask          Width  Physical lane of logical lanes 0 to 15
===================  =====  ==========================================================
none                 full   0 to 15 (16 and 17 copy lane 0)
5                    full   0 to 4, 6 to 16 (17 copies lane 0)
5, 11                full   0 to 4, 6 to 10, 12 to 17
3, 5, 11             half   9, 10, 12, 13, 14, 15, 16, 17 for lanes 0 to 7 and again
                            for lanes 8 to 15 (high half, 8 healthy against 7)
3, 11, 12            half   0, 1, 2, 4, 5, 6, 7, 8 twice (low half, 8 healthy against 7)
===================  =====  ==========================================================

As an example of reversal with both spares in use, take a failed mask of lanes
2 and 9 on an 18-lane reversed link. The TX map is 0, 1, 3 to 8 and 10 to 17.
The RX map is 17, 16, then 14 down to 9, then 7 down to 0. In the 16-lane build
a reversed link maps logical lane ``l`` to RX physical lane ``15 - l``.

Half width
----------

At half width a flit takes 8 cycles. Logical lanes 0 to 7 of beats 0 to 3 travel
in cycles 0 to 3 and logical lanes 8 to 15 of the same beats in cycles 4 to 7,
over the same 8 physical lanes, so the flit content and its check bytes are the
same as at full width. Each physical lane then carries two shares per flit.

Flit counters
-------------

Each direction has a 32-bit TX flit counter at the sender and a 32-bit RX flit
counter at the receiver. Both are 0 for the first flit after training and count
every flit, DATA or NOP, accepted or not, so flit ``N`` is the same flit at both
ends even when it is corrupted. The low 16 bits of the TX counter are sent in
every header. An accepted flit whose header count differs from the low 16 bits
of the RX counter starts a retrain.

``RX_FLITS`` and ``RX_REJECTED`` count verdicts. A flit whose four beats did not
all arrive in order in flit mode, such as one cut by a retrain, gets no verdict
and is counted in neither.

Training
--------

Training runs after reset, after a retrain and when the link is enabled. Every
TX physical lane, in use or not, sends training sets. A set is four words on
one lane with the same layout and check byte as a flit share.

======  ========  ===========================================================
Word    Bits      Field
======  ========  ===========================================================
0       31:0      Marker 0xD2D24B7E
0       35:32     Set index, 0 to 15, the same on all lanes, one more every set
1       4:0       Lane ID, the TX physical lane number
1       10:8      State: 1 TRAIN, 2 READY, 3 COUNTDOWN
1       11        Cold flag, set when the sender came out of reset or started a
                  cold retrain and has not reached flit mode since
1       12        Width the sender's RX asks of the partner's TX (1 for half)
1       31:14     Failed mask the sender's RX asks of the partner's TX (18 bits,
                  partner TX numbering)
1       39:32     Countdown value, 7 down to 0 in COUNTDOWN sets, else 0
2       1:0       Epoch, the sender's training count modulo 4 (see below)
2       3:2       Echo, the partner's epoch that the sender answers
3       39:32     CRC-8 check byte
======  ========  ===========================================================

All other bits are reserved and sent as 0. For example, the TRAIN set with index
5 on lane 3 of a cold sender has word 0 = 0x05D2D24B7E, word 1 = 0x0000000903,
word 2 = 0 and word 3 = 0xCC00000000.

The RX trains in these steps.

#. It waits until at least one lane has lock. From then it has 256 cycles to
   find the lanes. The search ends early when every lane has been found.
#. On each lane it looks for the marker with a good check byte. A lane is found
   after 4 consecutive good sets with the same position and lane ID.
#. It delays each lane by whole words so that sets with the same index line up,
   with one found lane as the latest. Every found lane is tried as that
   reference, and the one that lines up the most lanes within ``DESKEW_MAX``
   words is kept, the lowest-numbered on a tie. A lane that would need a delay
   above ``DESKEW_MAX`` words from it is failed. A single lane skewed too far
   therefore fails alone and does not drag the others down with it. Because the
   index repeats every 64 words, the alignment is unique for any skew under 32
   words.
#. It decides the orientation from the lined-up lanes. If at least as many show
   ID ``p`` on RX lane ``p`` as show ID ``NUM_LANES - 1 - p``, the link is
   straight, otherwise it is reversed, so a tie reads as straight. A lane whose
   ID does not match the orientation is failed.
#. Lanes without lock, lanes not found within the 256 cycles and the lanes
   failed above are added to the failed mask. If no lane was found at all, the
   search starts again.
#. The new lane delays settle for 8 cycles, and then the RX is trained.

When its RX is trained, our TX sends READY sets. They ask for the mask of our
RX in its last flit mode, or the mask of its switch if one was pending then
(see Warm retrain), with the lanes failed now added, converted to the
partner's TX numbering, and for half width when fewer than 16 healthy lanes
are left. Lanes failed by a training that did not reach flit mode, such as one
that ended in DOWN, are not kept and are tried again at the next training. The
mask and width are fixed from the first READY set until the next training. No
management acknowledgement is needed for a width chosen at training, because
the link is not running then. When neither half has 8 healthy lanes, or when
the 16-lane build has any failed lane, the link goes down.

Every training has an epoch. It is 0 in the first training after reset and
one more, modulo 4, at every later entry to training, and every set of a
training carries it. A return to READY sets (below) is not an entry to
training. The echo of a TRAIN or READY set is the epoch of the last good set
our RX found from the partner on any lane outside flit mode, also while it
trains its lanes, and 0 until one has been found after reset. The echo of a COUNTDOWN set is the partner's
epoch that made the partner ready, and it is kept through the countdown and
flit mode until the next training or return to READY.

The partner counts as ready once we have received 4 good sets from it in a
row in state READY or COUNTDOWN that echo our epoch and carry the same epoch.
Any other good set, a TRAIN set or one with another echo or epoch, starts the
count again, and the set that changes the epoch counts as the first of a new
run if it qualifies. A set with a bad check byte neither counts nor resets
the count. When our RX is trained and the partner is ready, our TX sends 8
COUNTDOWN sets, with countdown values 7 to 0 and the same mask and width. The
TX uses the mask and width that the partner's READY sets ask for. Flit 0 is handed off in
the cycle in which word 3 of the set with countdown value 0 is presented for
sending, so beat 0 of flit 0 follows that word directly on every lane, and both
flit counters count from 0 at that flit.

The partner's RX does not need the last sets of the countdown. It arms its
flit start from the first good COUNTDOWN set it receives that echoes its own
epoch and has a countdown value ``k`` from 1 to 7. A COUNTDOWN set with another
echo answers an earlier training of the receiver and never arms it. A good
TRAIN or READY set received after the arming set disarms the flit start until
the next such COUNTDOWN set. If the arming set has index ``s``, its
flit 0 starts at word 0 of the set position with index ``(s + k + 1) mod 16``,
which is the word after the set with value 0. For example, a set with index 14
and value 3 places flit 0 at the position of index 2. Each direction enters
flit mode on its own, and the link layer of an adapter is ready when both its
TX and its RX are in flit mode. With a 16-cycle channel the link comes up about
165 to 190 cycles after the reset of both adapters ends. A failed lane stays out
of use until a reset of the adapter whose RX failed it, and its TX lane sends
the copy of logical lane 0.

A good set whose epoch differs from the echo of our countdown, received while
our TX counts down or is in flit mode and our RX is not yet in flit mode, shows
that the partner has restarted and will not use our countdown. Our TX then
goes back to READY sets at its next set or flit boundary, while our RX stays
trained, so that the partner can train again and both ends count down anew.
This is not counted as a retrain and keeps our epoch.

These rules end every chase of restarts. A receiver enters flit mode only on a
countdown that answers its current training, so it never follows a countdown
that the partner started before it saw a restart, at any channel delay. A
restart voids every countdown that the partner sent to the restarting side
before it. The restarting side ignores them, and the partner goes back to READY
sets without a restart of its own. The partner can still enter flit mode on a
countdown that the restarting side sent before its restart, and then follows
with one retrain on the training sets it sees in flit mode, so a restart causes
at most one restart of the partner and none after that. The epoch has 2 bits, so a countdown that
answers a training four epochs back cannot be told from one that answers the
current training. That needs four restarts of one side between a set it sends
and the partner's answer to that set.

If the link is not up (our TX and our RX both in flit mode) within 8192 cycles
of entering training, training starts again. This counts as a retrain, while the first training after reset or
after the link is enabled does not. The timer does not run in DOWN.

Link states
-----------

The state shown in ``STATUS`` is the state of our end of the link.

============  =====  ==================================================================
State         Code   Meaning
============  =====  ==================================================================
DISABLED      0      ``CTRL`` bit 0 is 0. The TX sends all-zero words and the RX is idle.
TRAIN         1      Training, our RX not yet trained. The TX sends TRAIN sets.
READY         2      Our RX is trained. The TX sends READY sets.
COUNTDOWN     3      The TX sends COUNTDOWN sets.
FLIT          4      Our TX is in flit mode.
DOWN          7      Training found too few healthy lanes. The TX sends all-zero words.
============  =====  ==================================================================

The link is up when both our TX and our RX are in flit mode. DOWN has no
timeout and is left only by a retrain command, by clearing and setting ``CTRL``
bit 0, or by a reset. Setting ``CTRL`` bit 0 after it was cleared starts a warm
training.

Lane monitor
============

The lane monitor checks the CRC-8 of every 4-word share on every RX physical
lane, in use or not, after deskew and before the RX remap, while the RX is
trained (from the last step of Training until the next retrain) and in flit
mode. A lane that training failed, for its skew for example, is checked too.
Nothing is checked while the RX is still training, so a partner that sends
nothing adds nothing to ``LANE_ERR``. A failed share, or a share during which
lock was low in any cycle, is one error of that lane. It adds one to the lane's
lifetime count (``LANE_ERR``), a 32-bit count that saturates. Loss of lock has
no other effect on the monitor.

The windowed counters, which drive repair, are charged only in flit mode and
only from flits in which exactly one lane fails among the lanes not already in
the RX failed mask. A lane that is already replaced is left out, so it cannot
hide a second lane that starts failing. A lane fails in a flit when any of its
shares in that flit fails (two shares at half width), and it is charged one
error per flit. A share counts as part of a flit only if the lane was in flit
mode in all four of its words, so the shares around entering and leaving flit
mode charge no window. A flit in which two or more of these lanes fail is a
burst or a link event rather than a marginal lane. It adds one to ``MULTI_ERR``
and charges no window, so a short burst or a partner reset cannot use up the
spares.

Windows are tumbling and counted in flits. The window length (``WINDOW``) and
the threshold (``THRESHOLD``) are shared by all lanes. A lane whose windowed
count reaches the threshold raises one threshold event in that window, which
sets the threshold interrupt. All windowed counts restart at the start of each
window. The window position and the windowed counts carry on through retrains
and cold flushes, and only a reset clears them. Both registers act at once. A
window ends with the flit that brings its flit count to the current ``WINDOW``,
and an event is raised by the charge that brings a lane's count to the current
``THRESHOLD``.

Repair, half width and retrain
==============================

Both ends of a direction change its map together at an agreed flit. A change
that can be foreseen, a spare taking over from a failing lane, is applied at
once. One that cannot, the drop to half width, waits for a management
acknowledgement. These ideas follow *White Rabbit: a next generation
synchronization and control network for large distributed systems*, section
White Rabbit, Data Distribution, "eRSTP: semi-automatic re-configuration", and
section WR-based Control System, "Multicast for redundant controllers".

In what follows A sends and B receives the direction being repaired. B sees the
errors, so B drives the repair.

Spare repair
------------

When a threshold event names a lane that carries a logical lane and a healthy
spare is free, B adds the lane to its RX failed mask and picks the switch flit
``N = C + LEAD``, where ``C`` is the number of flits its RX has completed (so
flit ``C`` is the one arriving) and a ``LEAD`` of 0 is taken as 1. It sends
``MAP_REQ(id, mask, width, N)`` in the sideband of every B to A header until it
sees a map acknowledgement with that id, or until the link trains. B switches
its RX map at flit ``N`` whatever happens, because the failing direction may be
unable to carry an answer, and it goes on sending the same request after flit
``N`` while no acknowledgement has come. Only a newer request of B replaces it
in the header (see Collisions). A threshold event for a lane that carries no
logical lane, such as an unused spare at full width or a lane of the unused half
at half width, only adds the lane to the mask. No map changes and no MAP_REQ is
sent.

Request ids are 4 bits. B uses the next id, modulo 16, for every new request.
A takes a MAP_REQ when its id differs from the id of the last request it
took, or when it has taken none since the last training. Repeats of a request
that is pending at A or already applied are ignored.

Let ``F`` be the number of the next flit A's TX will hand off when it takes a
request. It is also the first flit whose link record carries the request's
acknowledgement (see below). A's TX map is ready 7 cycles after A takes a
request, so a switch at flit ``F`` or ``F + 1`` cannot always be met. If
``(N - F) mod 65536`` is at least 2 and below 32768 the request is in time, and
A switches its TX map at flit ``N``, so flit ``N`` is the first flit on the new
map at both ends. Otherwise the request is late. A request is late when it
comes with its switch flit fewer than 2 flits ahead, as with a small ``LEAD``,
or when every copy sent before A's TX reached flit ``N`` was lost and A takes
the first copy that gets through after it.

* A late request of the same width is applied at flit ``F + 2`` at full width
  and at flit ``F + 1`` at half width, the first flits for which the TX map is
  always ready. A's TX rewinds in the hand-off cycle of that flit as at flit
  ``N``. The flits sent on mismatched maps fail their checks at B and are
  replayed.
* A late request that changes the width would leave the two ends framing flits
  of different lengths. A starts a retrain at once instead, and training brings
  the link up with the requested mask and width.

From the time it takes a request, A sends ``map_ack_valid = 1`` and the
request's id in the link record of every flit until the next training.
B never waits for the acknowledgement to switch. It only stops the request and
ends B's rejected-flit hold (see Retrain).

A's TX rewinds to its oldest unacknowledged flit in the hand-off cycle of flit
``N``, and flit ``N`` itself is already sent on the new map. B's RX map changes
at word 0 of flit ``N``, and B opens a new NAK epoch at flit ``N`` if it is
still waiting for a replay. Flits lost while the lane was failing are then
resent at once on the new map. Each side sets the repair switched interrupt
when its map changes, at the switch flit or, for A, at the flit boundary where
it applies a late request. ``TX_MASK``, ``RX_MASK`` and the map registers show
the new values from then on.

As an example, take a ``LEAD`` of 64, a ``RETRAIN_LIMIT`` of 70 and a repair
decided while B's RX has completed 1000 flits, so ``N`` is 1064. Suppose the B
to A direction loses every flit that carries the request until A's TX has
handed off flit 1070. B has switched alone at flit 1064, so every A to B flit
from then on is rejected, but B's rejected-flit count stays held (see Retrain).
A's count is not held. A had handed off flit 1000 before B decided, so fewer
than 70 flit times pass from the decision until A hands off flit 1070, and A
rejects fewer than 70 flits in a row. The first copy A accepts is late, A
switches two flits after it and rewinds, and traffic runs on the spare
with no retrain. Its acknowledgement reaches B in the next link records, and B
stops sending the request. With the default ``RETRAIN_LIMIT`` of 32, A would
start a warm retrain instead, and training would bring the link up with the
mask B asked for.

Width change
------------

When a lane fails and no healthy spare is left, so that fewer than 16 healthy
lanes remain, B needs half width. It sets the ack pending status bit and the ack
needed interrupt, and waits for a write of 1 to ``MGMT_ACK``. Until then the
direction keeps its old map and relies on replay. If the lane is dead, the
direction carries nothing until the acknowledgement, while the reverse
direction keeps running, because acks and credits are read from the link
records of rejected flits. When the acknowledgement is written, B sends
MAP_REQ with the width flag set, picking ``N`` as above from the flits its RX
has completed at that time, and the handshake goes on as for a spare.

At half width a further lane failure is repaired in the same way at half width,
without an acknowledgement, while one half still has 8 healthy lanes. When
neither half has 8 healthy lanes, the link goes down.

Retrain
-------

A retrain takes both directions back to training. It is started by any of the
causes below and takes effect at the next flit boundary, from which the side
that starts it sends training sets. From its restart a side's RX takes no new
word, but a flit whose four beats it had received in flit mode is still judged
in the cycles after and taken as usual, its link record with acks and credits
included.

=============================================================  ======
Cause                                                          Kind
=============================================================  ======
Write of 1 to ``CTRL`` bit 1                                   warm
``RETRAIN_LIMIT`` consecutive rejected flits (see below)       warm
An accepted flit whose flit count does not match               warm
A late MAP_REQ that changes the width                          warm
Training sets seen in flit mode (see below)                    warm
Retry protocol error                                           cold
Credit protocol error                                          cold
=============================================================  ======

A receiver in flit mode watches every RX lane for training sets, a marker with
a good check byte, in any word position. A partner that has been reset
restarts its word counter at an arbitrary phase, so its sets need not line up
with our flits. The receiver starts a warm retrain when sets are seen on at
least 4 lanes in each of 8 consecutive cycles and one of those lanes carries
logical lane 2 or 3. In beat 0, logical lane 2 carries header byte 10 where
the marker has 0x7E, and logical lane 3 carries byte 16 where the marker has
0x4B. Byte 10 is 0 or 1, and 0x4B in byte 16 would be the reserved sideband
type 11, so neither lane ever holds a marker in a flit header. Payload that
happens to look like training sets therefore cannot force a retrain. The rule holds in every
flit-mode state, also while a width change waits for its acknowledgement, so a
partner that has been reset or has started a retrain is always followed.

A ``RETRAIN_LIMIT`` of 0 is taken as 1. The count of consecutive rejected flits
is reset by every accepted flit. It is held at zero while a width change waits
for its acknowledgement, and from B's repair decision until flit ``N`` has
passed and one of these has happened:

* the map acknowledgement with the request's id has arrived, or
* B's RX has completed flit ``N + 64``.

Neither the wait nor the switch is then cut short by a retrain. The bound of 64
flits (256 cycles at full width) is two round trips of 128 cycles, enough for a
request that A takes late to be applied and acknowledged. Once the hold ends,
``RETRAIN_LIMIT`` consecutive rejected flits start a warm retrain as usual, so a
request that is never answered still ends in a retrain. A late request is
acknowledged from flit ``F`` on but applied only at ``F + 2`` (``F + 1`` at half
width), so B can reject flits on the old map after its hold has ended, and with
a ``RETRAIN_LIMIT`` below 3 a late switch can end in a warm retrain.

A retrain caused by a protocol error trains cold, so that both sides flush and
the state that caused the error cannot cause it again after training.

Warm retrain
------------

A warm retrain keeps the failed masks, sequence numbers, NAK state, replay
buffer and credit counts. An outstanding MAP_REQ is dropped, also one that B
still repeats after its switch flit, and so is a switch that A has taken but
not yet applied. The mask B asked for is carried into training as B's requested
mask, and at link-up both ends use the map that B asks for. The flit counters
restart at 0. In the cycle after its countdown starts, each TX rewinds to its
oldest unacknowledged flit, unless either side is cold (see Cold restart).

Dead lanes in both directions
-----------------------------

A spare repair needs the reverse direction to carry its MAP_REQ, and the
sideband is read only from accepted flits. When an in-use lane dies in each
direction at about the same time, every flit is rejected both ways, so neither
request can be applied. The link records still get through, because one dead
lane takes out at most one of the two copies, so acks and credits keep
flowing, but no map acknowledgement comes back.

Each receiver still switches its RX map at its own switch flit and keeps
sending its request, and the flits keep failing. When its RX has completed
flit ``N + 64`` without an acknowledgement, the rejected-flit count is no
longer held, and after ``RETRAIN_LIMIT`` more rejected flits that side starts
a warm retrain, which the partner follows. Training asks for the masks that the
two receivers decided on, so the link comes back with both lanes replaced. No
payload byte is lost, because the retrain is warm and each TX replays from its
oldest unacknowledged flit. As an example, with lane 7 dead from A to B and
lane 11 dead from B to A under saturated traffic, each side counts one retrain,
and afterwards ``TX_MASK`` reads lane 7 at A and lane 11 at B.

Cold restart
------------

A side trains cold after its reset and after a protocol error, and says so in
the cold flag of its training sets. Each side decides between a flush and a
rewind in the cycle after its TX starts the countdown. If its own cold flag or
the partner's is set, it flushes its link layer then, and otherwise its TX
rewinds to its oldest unacknowledged flit. A side that flushes because of the
partner's flag sets the partner cold restart interrupt. The flush does the
following.

* The unacknowledged flits, ``next_seq - oldest`` of them, are dropped and
  added to ``DROPPED``. The sequence numbers, acks and NAK epochs restart at
  their reset values.
* The flit being assembled is emptied, and the slots it held are lost.
* At each TX ingress, every byte that the link layer has not yet taken into a
  flit is kept and sent after training, with one exception. The rest of a cell
  whose head has already been taken is removed, acknowledged or not, so the
  partner never sees a cell without its head. It is removed from the closed
  slots, the part-filled slot and the ingress queue, and then from the port as
  it arrives, up to and including its ``tlast`` beat. A closed slot that ends
  such a cell and starts the next is cut down to the start of the next cell. A
  control message whose first part has been taken is treated the same way.
* Each receiver keeps the slots in its RX buffers and delivers them, closes the
  cell that was open at the flush point with ``tuser`` set, and restarts its
  credit counts at the free space of its buffers (the depth less the slots
  written and not yet read). The close is placed in the class stream after the
  buffered bytes of the cut cell and takes no buffer slot and no credit. The
  transmitter's credit state restarts at 0.
* A receiver then delivers, per class, the slots still in its buffer, the
  close of the cut cell, and then the cells sent after training, starting
  with the first cell whose head had not been taken into a flit.

Cells can be lost in a cold restart. Every cell delivered after it is either
complete and unchanged, or a prefix of a sent cell whose closing beat has
``tuser`` set, and the order of the delivered cells is kept.

Registers
=========

The register block is an APB3 slave with 32-bit registers at byte addresses.
``pready`` is low in every cycle in which ``rst_n`` is low and high in every
other cycle, so the block inserts no wait states and every access completes in
its first access cycle. An access to an address not listed below completes
with ``pslverr`` high. That includes an address whose bits 1:0 are not zero and
``LANE_ERR`` of a lane that the build does not have. Its read data is 0 and its
write is ignored. Writes to read-only registers and to reserved bits are
ignored without an error, and reserved bits read as 0.

A write takes effect at the end of its access cycle, so the register shows the
new value and the logic behind it uses it from the next cycle. A read returns
the value held during the access cycle, before any update made at the end of
that cycle. ``prdata`` is 0 in every cycle that is not the access cycle of a
read. The two command bits, ``CTRL`` bit 1 and ``MGMT_ACK`` bit 0, act in the
cycle after the write. ``BUCKET_RATE`` acts one cycle later than the other
configuration registers, from the second cycle after its write, and the bucket
gains nothing in the first cycle after reset.

The register block registers every event and byte count on entry, so a
counter or ``INT_STATUS`` bit is updated one cycle after the unit that found
the event raised it, and reads the new value from the cycle after that. Where
this document gives a register timing relative to a port or to ``STATUS``, that
delay is included. For example, ``INT_STATUS`` bit 0 reads 1 from the third
cycle after the one in which ``STATUS`` bit 3 first reads 1, because the link
control raises its link up event one cycle after the link comes up.

Access types are RO (read only), RW (read and write), WO (write only, reads
0), W1C (a 1 written to a bit clears it) and WC (a counter that reads its value
and is cleared by a write of any data).

Register map
------------

=============  ====================  ======  ============  =============================================
Address        Name                  Access  Reset         Description
=============  ====================  ======  ============  =============================================
0x000          ``ID``                RO      0x4B443244    Block identifier
0x004          ``VERSION``           RO      0x00010000    Version 1.0
0x008          ``BUILD``             RO      per build     See below. 0x1203 for the default build.
0x00C          ``CTRL``              RW      0x00000001    See below
0x010          ``STATUS``            RO      0x00000000    See below
0x014          ``TX_MASK``           RO      0x00000000    Bits 17:0, failed mask in force on our TX
0x018          ``RX_MASK``           RO      0x00000000    Bits 17:0, failed mask in force on our RX, in
                                                           the partner's TX numbering
0x01C          ``TX_MAP0``           RO      0x0A418820    TX physical lane of logical lanes 0 to 5 in
                                                           the map in force, 5 bits each, lane ``l``
                                                           at bits ``5i+4:5i`` with ``i = l``
0x020          ``TX_MAP1``           RO      0x16A4A0E6    Logical lanes 6 to 11, ``i = l - 6``
0x024          ``TX_MAP2``           RO      0x0007B9AC    Logical lanes 12 to 15, ``i = l - 12``
0x028          ``RX_MAP0``           RO      0x0A418820    RX physical lane of logical lanes 0 to 5,
                                                           same layout
0x02C          ``RX_MAP1``           RO      0x16A4A0E6    Logical lanes 6 to 11
0x030          ``RX_MAP2``           RO      0x0007B9AC    Logical lanes 12 to 15
0x034          ``INT_STATUS``        W1C     0x00000000    Interrupt status, see Interrupts
0x038          ``INT_ENABLE``        RW      0x00000000    Interrupt enables, same bits
0x03C          ``MGMT_ACK``          WO      n/a           Write 1 to bit 0 to acknowledge a pending
                                                           width change
0x040          ``WINDOW``            RW      0x00001000    Bits 23:0, window length in flits (0 is
                                                           taken as 1)
0x044          ``THRESHOLD``         RW      0x00000008    Bits 15:0, errors per window (0 is taken as 1)
0x048          ``LEAD``              RW      0x00000040    Bits 15:0, flits from a repair decision to
                                                           its switch flit (0 is taken as 1)
0x04C          ``REPLAY_TIMEOUT``    RW      0x00000100    Bits 15:0, cycles
0x050          ``RETRAIN_LIMIT``     RW      0x00000020    Bits 15:0, consecutive rejected flits (0 is
                                                           taken as 1)
0x054          ``WEIGHT``            RW      0x00000404    Bits 7:0 cell 0 weight, bits 15:8 cell 1
                                                           weight (1 to 255, 0 is taken as 1)
0x058          ``BUCKET_RATE``       RW      0x00000800    Bits 15:0, token rate in 1/256 byte per
                                                           cycle (0x800 is 8 bytes a cycle, one eighth
                                                           of the link)
0x05C          ``BUCKET_DEPTH``      RW      0x00000200    Bits 15:0, bucket depth in bytes
0x080 + 4p     ``LANE_ERR[p]``       WC      0             Lifetime error count of RX physical lane
                                                           ``p``, for ``p`` below ``NUM_LANES``
0x100          ``MULTI_ERR``         WC      0             Flits with two or more failing lanes
0x104          ``TX_FLITS``          WC      0             Flits sent in flit mode, DATA and NOP,
                                                           replays included
0x108          ``RX_FLITS``          WC      0             Flits received in flit mode
0x10C          ``RX_REJECTED``       WC      0             Flits rejected
0x110          ``REPLAYS``           WC      0             TX rewinds
0x114          ``NAKS``              WC      0             NAK epochs opened by the RX
0x118          ``RETRAINS``          WC      0             Retrains started, training restarts
                                                           included, the first training after reset
                                                           or enable excluded
0x11C          ``DROPPED``           WC      0             Unacknowledged flits dropped by a cold flush
0x120          ``TX_BYTES0``         WC      0             Cell 0 payload bytes taken into flits, first
                                                           transmission only
0x124          ``TX_BYTES1``         WC      0             Same for cell 1
0x128          ``TX_BYTES2``         WC      0             Same for control
0x12C          ``RX_BYTES0``         WC      0             Cell 0 bytes delivered at the egress port
0x130          ``RX_BYTES1``         WC      0             Same for cell 1
0x134          ``RX_BYTES2``         WC      0             Same for control
0x138          ``ING_ERR0``          WC      0             Ingress errors on cell port 0
0x13C          ``ING_ERR1``          WC      0             Ingress errors on cell port 1
0x140          ``ING_ERR2``          WC      0             Ingress errors on the control port
0x144          ``PROTO_ERR``         WC      0             Retry and credit protocol errors
=============  ====================  ======  ============  =============================================

Every counter is 32 bits and saturates at 0xFFFFFFFF. A counter can step by
more than one in a cycle. The byte counters add the bytes of a slot or beat,
and ``TX_BYTES`` counts a slot when it joins the flit being assembled, so the
bytes of slots that a cold flush empties from that flit stay counted although
they are never sent. ``PROTO_ERR`` adds one for each of the three protocol
errors found in the cycle, so it can step by up to 3. For ``WINDOW``,
``THRESHOLD``, ``LEAD``, ``RETRAIN_LIMIT`` and the two weights, a written 0 is
used as 1, while the register reads back the 0 that was written.

=======  =========================  ======================================================
Reg      Bits                       Field
=======  =========================  ======================================================
BUILD    0                          ``SPARE_EN``
BUILD    1                          ``CTRL_EN``
BUILD    12:8                       ``NUM_LANES`` (18 or 16)
CTRL     0                          Link enable. Clearing it takes the link to DISABLED,
                                    setting it again starts training.
CTRL     1                          Retrain. A write of 1 starts a warm retrain in any
                                    state but DISABLED. Reads 0.
STATUS   2:0                        Link state, as in Link states
STATUS   3                          Link up
STATUS   4                          RX reversed
STATUS   5                          TX at half width
STATUS   6                          RX at half width
STATUS   7                          Ack pending, set while a width change waits for
                                    ``MGMT_ACK``
STATUS   8                          RX in flit mode
STATUS   9                          TX in flit mode
=======  =========================  ======================================================

Interrupts
----------

A bit of ``INT_STATUS`` is set by its event and stays set until software writes
1 to it. ``irq`` is high while any bit is set in both ``INT_STATUS`` and
``INT_ENABLE``.

====  ======================  ================================================================
Bit   Name                    Set when
====  ======================  ================================================================
0     Link up                 The link comes up (``STATUS`` bit 3 rises)
1     Link down               The link state enters DOWN, and at no other time
2     Ack needed              A width change starts waiting for ``MGMT_ACK``
3     Repair switched         A map changes at a switch flit
4     Retrain started         A retrain starts, or training restarts after its timeout, as
                              counted in ``RETRAINS``
5     Threshold event         A lane reaches the threshold in a window
6     Ingress error           Any ingress port counts an error
7     Partner cold restart    Our countdown starts while the partner's training sets carry
                              the cold flag
8     Protocol error          An ack, a sequence number or a credit count out of range is
                              found (any of the causes counted in ``PROTO_ERR``)
====  ======================  ================================================================

Collisions
==========

Where two requests meet on one register, counter or piece of link state, the
outcome is as follows.

+--------------------------------------+--------------------------------------------------------------+
| Case                                 | Outcome                                                      |
+======================================+==============================================================+
| A counter is read in the cycle its   | The read returns the old value. The next read shows the      |
| registered increment lands           | increment.                                                   |
+--------------------------------------+--------------------------------------------------------------+
| A counter is written, and so         | The counter becomes that increment, 1 for an event counter   |
| cleared, in the cycle its registered | or the byte count for a byte counter.                        |
| increment lands                      |                                                              |
+--------------------------------------+--------------------------------------------------------------+
| An ``INT_STATUS`` bit is cleared in  | The bit stays set.                                           |
| the cycle it is set                  |                                                              |
+--------------------------------------+--------------------------------------------------------------+
| ``MGMT_ACK`` is written with nothing | Ignored, without an error.                                   |
| pending                              |                                                              |
+--------------------------------------+--------------------------------------------------------------+
| ``MGMT_ACK`` is written twice        | The first write takes effect. The second finds nothing       |
|                                      | pending and is ignored.                                      |
+--------------------------------------+--------------------------------------------------------------+
| ``MGMT_ACK`` is written just before  | The write acts in the next cycle, and only if a width change |
| a width change starts waiting        | waits in that cycle. A write in the last cycle before        |
|                                      | ``STATUS`` bit 7 first reads 1 is honoured, and any earlier  |
|                                      | write is ignored. Software writes it after the ack needed    |
|                                      | interrupt.                                                   |
+--------------------------------------+--------------------------------------------------------------+
| A threshold event arrives while a    | The lane is remembered. When the rejected-flit hold of the   |
| switch is pending, while the hold    | repair in hand has ended (see Retrain), remembered lanes are |
| after it lasts, or while a width     | handled one at a time, lowest number first, against the mask |
| change waits                         | then in force. A lane already in the mask is ignored.        |
+--------------------------------------+--------------------------------------------------------------+
| B starts a new request while it      | The new request, with the next id, replaces the old one in   |
| still repeats an unanswered one      | the header. Its mask contains the lanes of the old one, so A |
|                                      | reaches B's map by applying the new request alone.           |
+--------------------------------------+--------------------------------------------------------------+
| Two lanes cross the threshold in one | They cross in different flits, because a flit charges at     |
| window                               | most one lane. Each raises its own event, and the second is  |
|                                      | handled as in the case above. If the two together leave      |
|                                      | fewer than 16 healthy lanes, the second needs ``MGMT_ACK``.  |
+--------------------------------------+--------------------------------------------------------------+
| MAP_REQ in both directions at once   | The two handshakes are independent. Each request travels in  |
|                                      | the sideband of the other direction and each acknowledgement |
|                                      | in a link record, so one header can carry both. Order is     |
|                                      | free.                                                        |
+--------------------------------------+--------------------------------------------------------------+
| A retrain command during a pending   | The retrain wins and the switch is dropped. The mask B had   |
| switch                               | decided on goes into training as its requested mask.         |
+--------------------------------------+--------------------------------------------------------------+
| Training sets seen while a switch is | As for a retrain command.                                    |
| pending                              |                                                              |
+--------------------------------------+--------------------------------------------------------------+
| A retrain command during training    | Training starts again, warm.                                 |
+--------------------------------------+--------------------------------------------------------------+
| A NAK with a new epoch at the switch | One rewind, from the oldest unacknowledged flit after the    |
| flit                                 | acks of that cycle, counted once. The epoch is honoured.     |
+--------------------------------------+--------------------------------------------------------------+
| An ack frees the entry that a        | The freed entry can be used by that hand-off, so the flit is |
| hand-off in the same cycle needs     | sent as DATA.                                                |
+--------------------------------------+--------------------------------------------------------------+
| A credit count arrives in the cycle  | Both apply. Order is free.                                   |
| a slot of the same class is sent     |                                                              |
+--------------------------------------+--------------------------------------------------------------+
| A reset of one adapter during a      | The reset side loses its state. The partner drops its        |
| replay                               | unacknowledged flits, those being replayed included, counts  |
|                                      | them in ``DROPPED`` and flushes as in Cold restart.          |
+--------------------------------------+--------------------------------------------------------------+
| A configuration register is written  | The new value acts from the next cycle.                      |
| while in use                         |                                                              |
+--------------------------------------+--------------------------------------------------------------+

Targets and how they are measured
=================================

Every target is measured with two adapters joined by a channel model that
delays each direction by 16 cycles with no skew, unless the test states
otherwise. A port is saturated when its source always offers a beat and the
egress ports of the far end keep ``tready`` high.

=========================  =============  ======================================================
Target                     Limit          Measurement
=========================  =============  ======================================================
Payload utilization        95% or more    Zero bit errors and a fixed map, both cell ports of A
                                          saturated and control idle. The cell bytes delivered at
                                          B's two cell egress ports over at least 10,000 cycles,
                                          starting 1,000 cycles after link-up, divided by 64
                                          bytes per cycle (204.8 Gb/s). Run with 65-byte cells and
                                          with lengths random from 64 to 1,518 bytes.
Fairness                   2%             Both cell ports saturated and control offered above its
                                          bucket rate. Over 10,000 consecutive flits the share of
                                          cell class ``n`` in the cell slots sent,
                                          ``Sn / (S0 + S1)``, must be within 2% (relative) of
                                          ``WEIGHTn / (WEIGHT0 + WEIGHT1)``.
Control latency            48 cycles      Both cell ports of A saturated and control messages of
                                          8 to 64 bytes offered below the bucket rate. For every
                                          message, the cycles from the handshake of its last beat
                                          at A's ``s_ctrl`` to the first cycle in which its first
                                          beat is valid at B's ``m_ctrl`` (store and forward).
Repair time                4,000 cycles   Saturated traffic and one in-use lane of A to B made to
                                          fail. From the cycle B raises the threshold event to the
                                          first cycle in which B delivers at a cell egress port a
                                          byte carried in flit ``N`` or later. Every byte must be
                                          delivered once and in order over the whole run.
Round trip                 128 cycles     Saturated traffic with the channel delays chosen so that
                                          the round trip of Link retry is 128 cycles. No NOP may
                                          appear on the lanes in steady state.
=========================  =============  ======================================================

The control latency budget is 41 cycles, leaving 7 in reserve.

====================================================  ======
Step                                                  Cycles
====================================================  ======
Ingress and slot close                                2
Arbitration and flit hand-off                         5
Retry and header                                      2
CRC and lane checks                                   1
Remap and PHY register                                1
Remaining beats of the flit                           3
Channel                                               16
PHY register and deskew                               2
Lane check and remap                                  2
CRC verdict                                           2
Sequence check                                        1
Class buffer and egress                               4
====================================================  ======

Three invariants hold at all times. Every lane map is a permutation of the
lanes in use. Every class delivers each byte once and in order, apart from the
losses of a cold restart described above. A backlogged cell class receives at
least its weight share of the slots that control leaves.

Protocol model results
======================

The replay, credit and map-switch rules of this specification were
model-checked in Murphi before their RTL was written. One model follows the
messages between the two ends of one direction, through flit losses, a spare
repair, a width change with its management acknowledgement, a warm retrain and
a cold restart of either end. It was later extended to the MAP_REQ that B
repeats after its switch flit. The other follows the retry transmitter cycle by
cycle around its one-port replay RAM. At the smallest sizes at which requests
still collide, they check that every byte is delivered once and in order, that
credits are conserved and never exceed the pool, that no replay entry is
overwritten or read while free, and that the link neither deadlocks nor stops
making progress. A third model follows the training sets of both ends, with
their epoch and echo, through up to three retrain commands at channels of 32
and 64 cycles, and shows that the link always comes up again. The results
recorded in *Protocol models*, section Results, show every run passing.

That document also gives the reduced sizes, what each model leaves out, and
the counterexamples found while the rules were settled. The rules the models
made us decide are part of this specification, in Rewinds, NAK epochs, Spare
repair, Retrain, Warm retrain and Cold restart.

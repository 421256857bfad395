Korea-D2D package link specification
=====================================

The package link, ``kor_plink``, carries the adapter's three traffic classes between two
packages over a four-lane SerDes channel. Each lane moves a 160-bit word per cycle at
400 MHz, so a 320-byte flit takes four cycles and the link carries 256 payload bytes every
four cycles, 204.8 Gb/s each way. The far end is a second ``kor_plink``.

The channel is longer and noisier than the die-to-die link of the adapter. Every flit
therefore carries eight interleaved Reed-Solomon codewords that repair one bad byte each
where it lands, a CRC-64 that catches what the code gets wrong, and a sequence number. The
receiver asks for exactly the flits it finds missing, and the sender replays only those.
Slots are placed in the receive buffers by their index within their class, so a lost flit
holds back only the classes that had slots in it.

The client side is the adapter's: two 512-bit cell ports and a 64-bit control port each way,
packed into 64-byte slots as byte streams by the adapter's class arbiter, with deficit round
robin between the cell classes and a token bucket on control. This document specifies what
is seen at the ports and registers, and the rules that both ends share.

Terms
-----

A *beat* is one cycle of the four lanes, 80 bytes. A *flit* is four beats. *Content* is the
304 bytes of header, payload and CRC-64 that the FEC protects together with its own check
symbols. A *slot* is 64 bytes of one class. Sequence numbers are 10 bits and all arithmetic on
them is modulo 1,024. *E* is the oldest sequence number that a receiver has not yet received.

Build parameters
----------------

================= ======= ===========================================================
Parameter         Default Meaning
================= ======= ===========================================================
``CTRL_EN``       1       0 leaves out the control class. ``s_ctrl_tready`` and
                          ``m_ctrl_tvalid`` are tied low, no control slot is sent and
                          the control credit count in every header is 0.
``RX_CELL_SLOTS`` 512     Depth in slots of each cell class receive buffer, a power of
                          two from 128 to 2,048
``RX_CTRL_SLOTS`` 128     Depth in slots of the control receive buffer, a power of two
                          from 32 to 2,048
``DESKEW_MAX``    8       Largest lane skew, in words, that training removes
================= ======= ===========================================================

Both ends of a link must be built with the same ``CTRL_EN``. Lint and a top-level smoke test
run on the default build and on ``CTRL_EN = 0``.

Ports
-----

All inputs are sampled on the rising edge of ``clk``. Byte 0 of a beat is ``tdata[7:0]``.

==================== ==== ===== ============================================================
Port                 Dir  Width Description
==================== ==== ===== ============================================================
``clk``              in   1     400 MHz clock
``rst_n``            in   1     Synchronous reset, active low
``s_cell0_tdata``    in   512   Cell port 0 data
``s_cell0_tkeep``    in   64    Byte enables, a run of ones from bit 0, partial only with
                                ``tlast``
``s_cell0_tlast``    in   1     Last beat of a cell
``s_cell0_tvalid``   in   1     Beat offered
``s_cell0_tready``   out  1     Beat taken when high with ``tvalid``
``s_cell1_*``        in   as 0  Cell port 1, same signals
``s_ctrl_tdata``     in   64    Control port data, same rules with 8 bytes a beat
``s_ctrl_tkeep``     in   8
``s_ctrl_tlast``     in   1
``s_ctrl_tvalid``    in   1
``s_ctrl_tready``    out  1
``m_cell0_tdata``    out  512   Cell port 0 out, every cell starting at byte 0
``m_cell0_tkeep``    out  64
``m_cell0_tlast``    out  1
``m_cell0_tuser``    out  1     On the last beat of a cell that a cold restart cut short
``m_cell0_tvalid``   out  1
``m_cell0_tready``   in   1
``m_cell1_*``        out  as 0  Cell port 1 out, same signals
``m_ctrl_*``         out  64    Control port out, same signals with 8 bytes a beat
``phy_tx_data``      out  640   Lane ``i`` in bits ``[160i+159:160i]``
``phy_rx_data``      in   640   Lane ``i`` in bits ``[160i+159:160i]``, word aligned per lane
                                with whole-word skew
``phy_rx_lock``      in   4     Lock of each RX lane
``paddr``            in   12    APB3 byte address of a 32-bit word
``psel``             in   1
``penable``          in   1
``pwrite``           in   1
``pwdata``           in   32
``prdata``           out  32
``pready``           out  1
``pslverr``          out  1
``irq``              out  1     Level, the OR of the enabled interrupt status bits
==================== ==== ===== ============================================================

The client ports follow the adapter's rules (see the Korea-D2D adapter specification, section
Ports): any cell length, ``tkeep`` contiguous from byte 0, a control message of any length
carried in 64-byte slot parts. A port held back because the link is down, or because its class
has no credit, keeps ``tready`` low once its ingress is full. Byte ``n`` of a PHY lane word is bits ``[8n+7:8n]`` of the
lane, and the PHY's own coding and scrambling lie below this interface.

Reset
-----

``rst_n`` is synchronous and must be held low for at least two cycles. While it is low every
``tready`` and ``tvalid`` output, ``pready``, ``pslverr`` and ``irq`` are low, so no port takes
or offers a transfer, and ``phy_tx_data`` is zero from the second cycle of reset (it is
registered). In the first cycle after
reset every input port may be driven: a cell or control beat offered then is taken into its
ingress, which holds up to three beats of a cell port and two of the control port while the
link is down (as in the adapter), and waits there until the link is up. Further beats wait
with ``tready`` low. An APB access completes normally, and the PHY inputs are sampled.

A reset of one ``kor_plink`` alone drops everything it held: its ingress queues, its replay
entries and its receive buffers. It then trains cold, and its partner, which sees the cold
flag in the training sets, flushes as the sections Cold restart and Flush describe. Cells
that the reset side had partly received are not delivered, and cells that it had partly sent
are closed by the partner with ``tuser`` set. Nothing delivered by either side after the
flush is lost or repeated.

Flit format
-----------

Lanes and beats
~~~~~~~~~~~~~~~

A flit is four beats sent in four consecutive cycles, and flits follow each other with no gap
while the link is in flit mode. Each lane carries 80 bytes of a flit, numbered ``q = 0`` to
79 in the order they are sent: beat ``t`` carries lane bytes ``q = 20t`` to ``20t + 19`` in
bytes 0 to 19 of the lane word.

Of the 320 bytes, 304 are content and 16 are FEC check symbols.

============= ======== ===========================================================
Content bytes Size     Field
============= ======== ===========================================================
0 to 39       40       Header
40 to 295     256      Payload, slot ``k`` in bytes ``40 + 64k`` to ``103 + 64k``
296 to 303    8        CRC-64 of content bytes 0 to 295, least significant byte first
============= ======== ===========================================================

Content byte ``b`` is placed as follows.

================ ============================ ===============================================
Content bytes    Lane                         Lane byte ``q``
================ ============================ ===============================================
0 to 239         ``(b mod 80) / 20``          ``20 * (b / 80) + b mod 20``
240 to 279       ``(b - 240) / 20``           ``60 + (b - 240) mod 20``
280 to 303       ``2 + (b - 280) / 12``       ``60 + (b - 280) mod 12``
================ ============================ ===============================================

So beats 0 to 2 carry content bytes 0 to 239 lane after lane, and the last beat carries
content bytes 240 to 279 on lanes 0 and 1 and content bytes 280 to 303 in lane bytes 60 to 71
of lanes 2 and 3. Lane bytes 72 to 79 of lanes 2 and 3 (bytes 12 to 19 of their beat 3 words)
hold the 16 check symbols. The CRC is in lane 3, lane bytes 64 to 71, and the whole of slot 3
and the CRC are therefore in the last beat or before it, as are all check symbols.

Header
~~~~~~

Header bit ``i`` is bit ``i mod 8`` of content byte ``i / 8``. Reserved bits are sent as zero
and ignored on receipt.

======= ====== ============================================================
Bits    Field  Meaning
======= ====== ============================================================
0       kind   1 for a DATA flit, 0 for a NOP
1       replay 1 when the flit is a replay of a flit sent before
7:2            Reserved
17:8    seq    Sequence number of a DATA flit, 0 in a NOP
23:18          Reserved
33:24   next   The sender's next new sequence number
39:34          Reserved
49:40   ack    The sender's E minus 1, the last flit it received in order
55:50          Reserved
87:56   req0   The newest replay request (format below)
119:88  req1   The request before it
131:120 cr0    Cumulative credit return of cell class 0
143:132 cr1    Cumulative credit return of cell class 1
155:144 cr2    Cumulative credit return of the control class
159:156        Reserved
191:160 d0     Descriptor of slot 0 (format below)
223:192 d1     Descriptor of slot 1
255:224 d2     Descriptor of slot 2
287:256 d3     Descriptor of slot 3
319:288        Reserved
======= ====== ============================================================

A replay request is 32 bits.

====== ====== ==============================================================================
Bits   Field  Meaning
====== ====== ==============================================================================
0      valid  The request is present
7:1           Reserved
15:8   number Request number, counted by the requesting receiver
25:16  seq    Sequence number of the flit asked for
31:26         Reserved
====== ====== ==============================================================================

A slot descriptor is 32 bits. Its low 16 bits are the adapter's slot descriptor.

====== ======== ============================================================================
Bits   Field    Meaning
====== ======== ============================================================================
0      valid    The slot holds data
2:1    class    0 cell 0, 1 cell 1, 2 control
3      has_end  A cell or control message ends in this slot
9:4    count    Number of bytes in the slot minus 1
15:10  end_pos  Byte position of that end, 0 to 63, free when ``has_end`` is 0
27:16  index    The slot's index in its class, modulo 4,096
31:28           Reserved
====== ======== ============================================================================

A NOP has zero descriptors and a zero payload. A DATA flit may have empty slots (valid 0),
whose payload bytes are zero.

CRC-64
~~~~~~

The CRC is CRC-64/XZ: the ECMA-182 polynomial 0x42F0E1EBA9EA3693, bits reflected in and out,
initial value and final XOR all ones. Its check value on the ASCII string ``123456789`` is
0x995DC9BBDF1939FA. It covers content bytes 0 to 295 in order and is stored least significant
byte first in content bytes 296 to 303. (In crcmod this is ``mkCrcFun(0x142F0E1EBA9EA3693,
initCrc=0, rev=True, xorOut=0xFFFFFFFFFFFFFFFF)``, because crcmod's initial value is given
after the final XOR.)

FEC
~~~

The FEC is eight interleaved Reed-Solomon codewords RS(40,38) over GF(2^8) with the primitive
polynomial x^8 + x^4 + x^3 + x^2 + 1 (0x11D) and generator roots alpha^0 and alpha^1, where
alpha = 2. Lane byte ``q`` of lane ``l`` belongs to codeword ``q mod 8`` as its symbol

    ``s = 4 * (q / 8) + l``

So codeword ``j`` holds lane bytes ``j, j + 8, ..., j + 72`` of every lane, ten of each, in the
order they are sent, and any eight consecutive bytes of one lane, across a beat boundary too,
fall into eight different codewords. Symbols 0 to 37 are data and symbols 38 and 39 (lane
bytes ``72 + j`` of lanes 2 and 3) are the check symbols. Symbol 0 is the coefficient of
x^39, and the check symbols are exactly the two parity bytes that reedsolo's ``RSCodec(2)``
appends to symbols 0 to 37 in that order, so every codeword ``c`` meets

    ``S0 = c_0 + c_1 + ... + c_39 = 0`` and ``S1 = c_0 alpha^39 + c_1 alpha^38 + ... + c_39 = 0``

A burst of up to 57 bits on one lane touches at most eight consecutive bytes of that lane and
so at most one symbol of each codeword.

Worked example
~~~~~~~~~~~~~~

A DATA flit with sequence number 5, next 6, ack 1023 (nothing received yet), no requests,
credit returns 512, 512 and 128, and one slot of cell 0 in slot 0: 64 bytes 0x00 to 0x3F, the
end of a cell at byte 63, index 0. Its descriptor is 0x0000_FFF9 and its header, content
bytes 0 to 39, is

::

    01 05 00 06 00 ff 03 00 00 00 00 00 00 00 00 00
    02 20 80 00 f9 ff 00 00 00 00 00 00 00 00 00 00
    00 00 00 00 00 00 00 00

The CRC-64 of content bytes 0 to 295 is 0x55C591F0BC4F2CE7. The check symbols of codewords 0
to 7 are (2C, 1D), (68, B2), (F8, 1B), (57, C1), (6E, B2), (E2, A0), (4F, A5) and (C3, BA),
the first of each pair on lane 2 and the second on lane 3. The lane words, byte 19 first, are

::

    beat 0 lane 0  0080200200000000000000000003ff0006000501
    beat 0 lane 1  000000000000000000000000000000000000fff9
    beat 0 lane 2  131211100f0e0d0c0b0a09080706050403020100
    beat 0 lane 3  27262524232221201f1e1d1c1b1a191817161514
    beat 1 lane 0  3b3a393837363534333231302f2e2d2c2b2a2928
    beat 1 lane 1  000000000000000000000000000000003f3e3d3c
    beat 1 lane 2  0000000000000000000000000000000000000000   (and all of beat 2,
    beat 1 lane 3  0000000000000000000000000000000000000000    and lanes 0 and 1 of beat 3)
    beat 3 lane 2  c34fe26e57f8682c000000000000000000000000
    beat 3 lane 3  baa5a0b2c11bb21d55c591f0bc4f2ce700000000

FEC decoding
------------

The decoder works on each codeword alone, after the last beat of the flit, with the two
syndromes ``S0`` and ``S1`` above computed over the received symbols.

====================================== =====================================================
Syndromes                              Outcome
====================================== =====================================================
Both zero                              The codeword passes unchanged
Both nonzero, ``p <= 39``              One bad byte: symbol ``39 - p`` is corrected by
                                       adding ``S0`` to it, where ``p = (log S1 - log S0)
                                       mod 255``
Both nonzero, ``p > 39``               Uncorrectable
Exactly one zero                       Uncorrectable
====================================== =====================================================

Every flit with at most one bad byte in each codeword is therefore delivered as it was sent.
Two or more bad bytes in one codeword either make it uncorrectable or, when their syndromes
happen to look like one bad byte, are miscorrected: the decoder changes a third byte and
passes the codeword. A miscorrected flit fails the CRC-64 (unless the corruption matches the
CRC, about once in 2^64) and is rejected like any other.

A flit is accepted only if no codeword is uncorrectable and the CRC-64 of the corrected content
matches. Everything in a rejected flit, the header included, is ignored.

Each corrected byte is charged to the lane that carried it, ``s mod 4``, in the corrected-byte
counters of that lane, whether the flit is then accepted or not. A corrected check symbol is a
corrected byte too. Each uncorrectable codeword adds one to the uncorrectable codeword count.

Selective replay
----------------

At most 128 flits are unacknowledged at any time, so any sequence number a receiver can see
is either new (0 to 127 ahead of E), a duplicate (1 to 128 behind E, or ahead of E and already
received), or a protocol error. After reset and after every cold restart both ends start with
next sequence number 0, E = 0 (so ack 1023), no flit outstanding and request numbers at 0.

Sending
~~~~~~~

Every flit time the sender chooses, in this order:

1. a replay from its request queue,
2. a new DATA flit, if the arbiter has given it at least one slot and fewer than 128 flits are
   unacknowledged,
3. a NOP.

A new DATA flit takes the next sequence number, and its payload, descriptors and slot indices
are written to replay entry ``seq mod 128`` while it is sent. A replay reads that entry back
and sends it with its original sequence number, descriptors and indices and the replay flag
set. The fields ``next``, ``ack``, ``req0``, ``req1`` and the credit returns are fresh in
every flit, replays and NOPs included. NOPs carry no payload, take no sequence number and are
not stored.

Every accepted flit, DATA or NOP, new, replayed or duplicate, and even one whose sequence
number the receiver finds in error, delivers its ``ack``, requests and credit returns to the
far sender. The ack is read first, then the older request, then the
newer one. Let ``U`` be the sender's oldest unacknowledged sequence number and ``N`` its next
one.

* An ack ``A`` with ``(A + 1 - U) mod 1024 <= (N - U) mod 1024`` frees every entry up to ``A``,
  and ``U`` becomes ``A + 1``. Any other ack acknowledges a flit never sent and is a protocol
  error.
* The sender keeps the number ``L`` of the last request it took. Headers arrive in order, and
  the older request of a header is always the one made just before the newest, so the newest
  request is new when its number is not ``L``, and the older one when neither number is ``L``.
  ``L`` then becomes the newest number. Any other request is a copy already seen and is
  ignored, so every request number is served at most once. (A window compare on the numbers
  would fail here: once the receiver had made 128 requests that were all lost, the sender
  would take every new one for an old copy until the numbers wrapped.)
* A new request for sequence number ``R`` with ``(R - U) mod 1024 < (N - U) mod 1024`` names an
  unacknowledged flit and enters the request queue of 8 entries, in arrival order. If the
  queue is full the request is dropped and counted. A request with ``(U - R) mod 1024`` from 1
  to 128 names a flit already acknowledged and is dropped and counted. Any other names a flit
  never sent and is a protocol error.
* A queued request whose flit is acknowledged before it is served is skipped, and takes no flit
  time.

Sender details
~~~~~~~~~~~~~~

These details of the sender are seen in the flits it sends and in its counters.

* The kind of each flit is chosen one cycle before its flit time from the state at that point.
  The first flit after flit mode begins is a NOP, and a flit time that the link is not ready
  for is a NOP too.
* Slots are taken from the arbiter into the four positions of the next flit in order, from
  position 0, so the empty slots of a DATA flit are its last ones.
* A received header's ack and requests take effect two to four cycles after the flit is
  accepted, never between the choice of a flit and its flit time.
* An ack outside the range above is a protocol error and is otherwise ignored. A request for
  a flit never sent is a protocol error and still counts as the last request number taken.
* The queue is full when it holds 8 entries, and an entry served or skipped in the same cycle
  does not make room. If a header brings two new requests and only one fits, the older is
  queued and the newer is dropped.
* Two requests for the same flit with different numbers are both queued and both served.
* A replay due in the flit time in which a warm retrain starts is not sent, and the request is
  lost with the queue, to be asked for again by the receiver. The requests of every header
  accepted before the retrain are lost with it too, even those still being worked out when it
  starts. Such a header's ack and request numbers are still taken, and its requests for
  unacknowledged flits count in ``REQ_QUEUED``.
* A flush counts ``(N - U) mod 1024`` dropped flits, taken before any ack still being worked
  out.

Receiving
~~~~~~~~~

The receiver keeps E, a received map of the 128 sequence numbers from E, the frontier F (one
past the highest sequence number known to have been sent), a requested map over the same
sequence numbers, and its request number counter.

* Every accepted flit moves F to its ``next`` field if that is later. A ``next`` with
  ``(next - E) mod 1024`` over 128 is a protocol error, because the far end can never have more
  than 128 flits past the last one we acknowledged.
* An accepted DATA flit with ``d = (seq - E) mod 1024`` below 128 whose received bit is clear
  is new: its bit is set, F moves past it if needed, and its valid slots are placed in the
  class buffers. With ``d`` below 128 and the bit set, or with ``(E - seq) mod 1024`` from 1 to
  128, it is a duplicate: its slots are dropped and it is counted. Any other sequence number is
  a protocol error.
* E moves past every received flit, so the ack (E - 1) covers only flits received in order.
* A sequence number from E up to but not including F that is not received is *missing*.
  Each new request names the oldest missing flit that is not marked requested, marks it, and
  takes the next request number, counted modulo 256 (the first after reset or a cold restart
  is 1, and 0 follows 255). It becomes
  ``req0`` of the following headers, and the request before it ``req1``. A new request is made
  only once the current newest one has gone out in a header, so every request is carried by at
  least two consecutive headers and a single lost flit in the other direction loses no request.
  This does not hold across a warm retrain or a disable. A request first carried by the flit
  that is then left unsent counts as gone out, so it may ride in one sent header only. If that
  header is lost, the flit it names is asked for again after REQUEST_TIMEOUT.
* A flit still missing REQUEST_TIMEOUT cycles after its last request loses its requested mark
  and is asked for again, which covers a request lost with two reverse flits in a row and a
  replay that was itself lost. The timer may run coarsely, within half of its value.
* If E has not moved for REPLAY_TIMEOUT cycles while a flit is missing, the whole requested map
  is cleared.

A rejected flit is not a loss by itself. The loss is seen when a later accepted flit shows
that a sequence number is missing, by its own sequence number or by its ``next`` field, so the
first good flit after a loss, a NOP included, brings the request. No timer is waited on in the
usual case, and the lost flit arrives about one round trip after the good flit behind it.

A retransmission that arrives after a re-request made it unnecessary is dropped as a
duplicate by the received map.

Receiver details
~~~~~~~~~~~~~~~~

These details of the receiver are seen in the headers it sends and in its counters.

* A flit whose sequence number or ``next`` field is a protocol error changes no receiver state.
  It is not placed, and it moves neither F nor E.
* Accepting a flit clears its requested mark, so a flit is never both received and requested.
* A new request is made at the earliest three cycles after the accepted flit that shows the
  loss, and only after the flit TX has taken the previous newest request into a header. A
  header therefore never carries a request that is newer than the state it was made from.
* The request timer ticks every ``max(REQUEST_TIMEOUT / 2, 1)`` cycles (integer division), and a
  requested mark is cleared at the third tick after the request. A mark therefore expires 257
  to 384 cycles after its request at the default of 256, never earlier than REQUEST_TIMEOUT.
* The replay timer counts the cycles in a row in which E has not moved while a flit is missing,
  and clears the requested map in the REPLAY_TIMEOUT-th such cycle, after which it counts
  again from zero.
* Both timers run only while the link is ready, and a warm retrain restarts them. A warm retrain
  keeps the two newest requests, which go on riding in the headers.
* The valid slots of a new flit are placed one a cycle in slot order, from the cycle after the
  flit is accepted.
* A flit whose last beat is presented at the beat output at least 3 cycles before the set
  boundary at which our side restarts is still judged, and it is placed and its header taken in
  the cycles after the restart, while our TX already sends training sets. A later flit is not
  judged and is found missing after training like any lost flit.

Protocol errors
~~~~~~~~~~~~~~~

These are protocol errors. Each is counted by kind, raises the protocol error interrupt and
starts a cold restart, because a warm retrain would keep the state that caused it.

============================= =============================================================
Kind                          Seen by
============================= =============================================================
Ack of a flit never sent      Sender, on an accepted header
Request for a flit never sent Sender, on an accepted header
Sequence number out of range  Receiver, on an accepted DATA flit or the ``next`` field
Slot into a valid entry       Receive buffer, at placement
Credit beyond the buffer      The class arbiter, when a credit return exceeds the far
                              buffer's depth
============================= =============================================================

Protocol models
~~~~~~~~~~~~~~~

The rules of this section, with placement, credits, a warm retrain and the reset of one side,
are model-checked in Murphi (see *Protocol models*, section Package link), and so is the map
pipeline of the retry RX. The models found one fault in the rules as first written: the sender
took a request as new when its number was 1 to 127 ahead of the last one taken, and a receiver
whose requests had all been lost 128 times in a row was then ignored until the numbers
wrapped. The numbering rule of Sending above is the fix. Writing the models also fixed these
points of the rules: a warm retrain keeps the two newest requests, which go on riding in the
headers, a queued request for an acknowledged flit is skipped when it reaches the head of the
queue, and the header of a new DATA flit carries ``next`` equal to its own sequence number
plus 1.

Slot placement and credits
--------------------------

The class arbiter gives every slot its index in its class: slot ``k`` of class ``c`` is the
``k``-th slot that class has sent since reset or the last cold restart, modulo 4,096. The
receiver writes a new slot of class ``c`` with index ``k`` into entry ``(k + B_c) mod
DEPTH(c)`` of that class's buffer and sets the entry's valid bit. ``B_c`` is 0 after reset
and is set by a cold restart. Each class reads its buffer in entry order and stops at the
first entry that is not valid, so the slots of a class leave in index order, and a lost flit
delays only the classes that had slots in it. A read entry becomes free.

Credits are counted in slots and are cumulative, 12 bits per class. The receiver returns in
every header, per class, the number of slots read out of the buffer since reset, starting at
the free space of the buffer (its depth after reset). The sender sends slot ``k`` of class
``c`` only while ``k`` is below the last count it received for that class, modulo 4,096. The
entry of slot ``k`` is therefore free when slot ``k`` arrives, in whatever order flits
arrive, and a slot that finds its entry valid is a protocol error. A replayed slot keeps its
index and takes no credit again. Credit returns, acks and requests ride in every header and
need no credit themselves.

A class at ``r`` slots a cycle needs a buffer of about ``r`` times the credit loop plus the
recovery gap of a loss to keep its share through a loss, about ``345 r`` slots at a 64-cycle
channel. 512 slots cover a cell class at the full rate and 128 cover a control class capped
at a third of the link.

Arbitration between the classes is the adapter's, unchanged: control has strict priority while
its token bucket holds a slot's worth of tokens, and the cell classes share the rest by deficit
round robin with the weights of the registers. A class is offered only with a slot ready and a
credit, so a class whose credits never return leaves the others their full share.

Training and link control
-------------------------

Every lane carries training sets until the link is in flit mode. The link controller
sends them, and the deskew finds them on the received
lanes, lines the lanes up and reads the lane order. Once both receivers are trained, each side
counts down and starts sending flits on a set boundary that the partner can predict, so flit 0
needs no separate framing.

A free-running 6-bit word counter in the controller paces the TX. Bits [1:0] give the word of
the set and bits [5:2] the set index, so a set takes 4 cycles and the index repeats every 64
words. Flits are 4 beats long and start on the same boundaries.

Training-set format
~~~~~~~~~~~~~~~~~~~

A set is four 160-bit words on every lane.

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - Marker, 32'h4B7E_D2C5 repeated five times
   * - 1
     - Fields, below
   * - 2
     - Inverted marker
   * - 3
     - Copy of word 1

.. list-table:: Fields of word 1
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - [3:0]
     - index
     - Set index, 0 to 15, the same on all lanes of one set
   * - [5:4]
     - epoch
     - The sender's training epoch, counted up modulo 4 at every entry to Training. The count
       takes effect from the second set after reset or after a re-enable (the first carries 3
       after reset and the previous epoch after a re-enable), so the first training after reset
       has epoch 0
   * - [7:6]
     - echo
     - The partner's epoch as last read, latched at the countdown start in countdown sets
   * - [9:8]
     - lane_id
     - TX lane number
   * - [15:10]
     - reserved
     - 0
   * - [18:16]
     - state
     - 1 training, 2 ready, 3 countdown
   * - [19]
     - cold
     - The sender is restarting cold
   * - [23:20]
     - countdown
     - Sets left before flit 0, 7 down to 0, in countdown sets only
   * - [31:24]
     - reserved
     - 0
   * - [39:32]
     - check
     - XOR of bytes 0 to 3 of the word and 8'hA5
   * - [159:40]
     - reserved
     - 0

A receiver accepts a set when word 0 is the marker, word 2 the inverted marker, word 3 equals
word 1, the check byte matches and the state is 1, 2 or 3. The reserved bits are not checked
apart from the copy. For example, set 5 on lane 2 of a side that is ready and warm has
40'hA0_0002_0205 in the low bits of word 1 (index 5, lane 2, state 2, epoch and echo 0, and
the check 8'h05 ^ 8'h02 ^ 8'h02 ^ 8'h00 ^ 8'hA5 = 8'hA0).

Deskew
~~~~~~

The PHY delivers whole words on each lane, so lanes differ only by whole words. Every received
lane runs through a history line of max(DeskewMax, 3) + 1 words. On each lane we time-stamp
every accepted set against a local word counter, less four times its index. A lane is found
after 4 sets in a row with the same stamp and lane ID while its lock stays high. A lane that
loses lock starts again.

The search ends when all four lanes are found, or after 256 cycles. We then try each lane as
the reference and keep the one behind which the most lanes lie within DeskewMax words, the
lowest-numbered on a tie, and delay every lane by its distance to the reference. After that the
same set index lines up on all lanes. For example, with lane skews of 0, 9, 2 and 1 words and
the default DeskewMax, lanes 1 and 2 each have three lanes, themselves included, within 8 words
behind them, so lane 1 is kept and lane 0 fails. DeskewMax defaults to 8 and must stay below
32, so that the 64-word index period gives one answer only.

The lane IDs then give the lane order. The order is straight when RX lane q carries lane ID q
on every lane, and reversed when it carries 3 - q on every lane (TX lane p arrives on RX lane
3 - p). Any other order fails. The aligned lanes are put back into TX order before they leave
the deskew.

Training fails when a lane has no lock, no consistent sets, a skew beyond the limit or an ID
that fits neither order. lane_fail then marks those lanes. For an ID that fits neither order,
the lanes that disagree with the order held by most lanes are marked, and straight wins a tie.
For example, with TX lanes 1 and 2 crossed in the channel, lane_fail reads 4'b0110.

.. list-table:: Receive latency
   :header-rows: 1

   * - Path
     - Cycles
   * - phy_rx_data to the beat output, latest lane
     - 2
   * - phy_rx_data to the beat output, other lanes
     - 2 plus the lane's delay
   * - TX word on phy_tx_data to the partner's beat output
     - Channel delay plus largest lane skew plus 2

Link states
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State (``STATUS.STATE``)
     - TX sends
     - Left when
   * - Disabled (0)
     - Zeros
     - ``CTRL.ENABLE`` is high at a set boundary: training starts
   * - Training (1), or 5 for a warm retrain
     - Sets, state training
     - The deskew reports its result: Ready on a pass, Down on a failure
   * - Ready (2)
     - Sets, state ready
     - Two sets in a row from the partner say ready or countdown, echo our epoch and carry the
       same partner epoch: Countdown at the next set boundary
   * - Countdown (3)
     - 8 countdown sets, 7 to 0
     - After the set with countdown 0: Flit
   * - Flit (4)
     - Flit beats
     - A retrain or cold restart
   * - Down (7)
     - Sets, state training
     - 2,048 cycles after entry, at a set boundary: training starts again

Every state other than Disabled goes to Train at the next set boundary when a retrain or cold
restart is requested, and to Disabled when ``CTRL.ENABLE`` is low at a set boundary. Ready,
Countdown and Flit go to Down when the link is not ready 4,096 cycles after Ready was entered
from Training (the partner never got ready). That is reported as a training failure with the
lane_fail bits of the last training.

A side in Countdown, or in Flit while its receiver is not in flit mode, that reads a valid set
whose epoch differs from the echo of its countdown knows that the partner has restarted and will
not use that countdown. Its TX goes back to Ready at the next set boundary and its receiver stays
trained. This is not a retrain and is not counted. The 4,096-cycle limit runs on through such
returns, so a partner that keeps restarting still sends the side to Down.

A side sends ready only while its own receiver is trained, so the partner counts down only when
it knows that we can receive. Both sides go through the same steps, and the link is ready when
both directions are in flit mode.

Flit start
~~~~~~~~~~

The countdown starts at a set boundary, in the cycle c where the counter reads word 3. The sets
with countdown 7 to 0 then follow on phy_tx_data. The controller ticks the flit TX in the last
cycle of the set with countdown 1 and every 4 cycles after that. The flit TX puts beat 0 of a
flit on its beat output 5 cycles after the tick, and phy_tx_data is
registered, so beat 0 reaches the lanes 6 cycles after the tick.

.. list-table:: Countdown started in cycle c
   :header-rows: 1

   * - Cycle
     - Event
   * - c + 1
     - The flush, if one side is cold
   * - c + 2 to c + 5
     - Set with countdown 7 on phy_tx_data
   * - c + 28
     - First tx_tick (flit 0)
   * - c + 30 to c + 33
     - Set with countdown 0 on phy_tx_data
   * - c + 34
     - Beat 0 of flit 0 on phy_tx_data
   * - c + 38
     - Beat 0 of flit 1

In flit mode tx_tick is high exactly one cycle in four, in every cycle with counter word 3, and
beat b of every flit is on phy_tx_data in a cycle with counter word b.

The receiver reads the partner's sets on the aligned lanes. A countdown set arms the flit start
only when its echo equals our epoch, because any other countdown answers one of our earlier
trainings. When the first such set, with countdown k, has its word 3 at the aligned output in
cycle T, beat 0 of flit 0 is presented in cycle T + 4k + 1 with index 0, unless a valid set
that is not a countdown set is read in cycles T + 1 to T + 4k. That set disarms the flit start, and the next valid countdown set with
our epoch as echo arms it again. From then on the beat output is valid in every cycle with
index 0, 1, 2, 3 repeating, and the receiver is in flit mode. The link is up (``STATUS.LINK_UP``)
while our TX is in Flit and our receiver is in flit mode.

With a 16-cycle channel and lane skews of 0 to 8 words, the link came up 127 to 151 cycles after
reset on both sides in simulation.

Warm retrain
~~~~~~~~~~~~

A warm retrain is started by any of these:

- A write of 1 to the retrain bit of ``CTRL``, in any state but Disabled.
- RETRAIN_LIMIT rejected flits in a row (default 16). Every rejected flit counts, and an
  accepted flit or leaving flit mode clears the count.
- Loss of lock on any lane in Ready, Countdown or Flit.
- Training sets seen in flit mode, that is a whole and consistent set on all four lanes whose
  marker word sits where beat 0 of a flit would be. The partner keeps its word counter when it
  retrains, so its sets land there. Beat 0 of lane 0 starts with the header's kind byte, which
  can never equal the marker, so traffic cannot fake a set.

The restart is taken at the next set boundary, and a warm one is counted in ``RETRAINS`` and
raises interrupt bit 3 one cycle later, unless the side is cold. The flit ticked in the last 4 cycles before the restart is not
sent, and its loss is found by the partner's retry RX from the next-sequence field of the first
flits after training, as for any lost flit. The retry units keep the sequence numbers, the replay
RAM, the received map and the credits, and clear the requested map and the request queue.

Cold restart
~~~~~~~~~~~~

A protocol error (see Protocol errors) starts a cold restart at the next set boundary instead. A side also
trains cold after reset. While a side is cold it sends the cold flag in every set, and it stays
cold until its link is ready.

At the countdown start, a side flushes if it is cold itself or the last set it read from the
partner had the cold flag. The flush then takes place, in cycle c + 1 above. Because
the partner keeps its flag until its own link is ready, both sides flush, each exactly once per
bring-up. A cold restart that fails before link_ready flushes again at the next countdown.

Every flush except the first one after reset is counted in ``COLD_RESTARTS`` and raises
interrupt bit 4. A side that is reset therefore reports no cold restart, and its partner
reports one.

Link down and retry
~~~~~~~~~~~~~~~~~~~

A failed training sends the side to Down (7). Interrupt bit 2 is raised, ``STATUS.LANE_FAIL``
shows the lanes at fault, and the TX keeps sending sets with state training so that the partner's
receiver stays trained. A new attempt starts 2,048 cycles later, so a side with a lane that
never locks reports a failure about every 2,300 cycles. When the lane comes back, the next
attempt brings the link up.

Enable and reset
~~~~~~~~~~~~~~~~

``CTRL.ENABLE`` is taken at set boundaries, so a disable never cuts a flit. As at a restart,
the flit ticked in the last 4 cycles before the disable is not sent, and the partner asks for it
after training. While it is low the TX
sends zeros, the receiver is held untrained and the state is Disabled (0). Training starts
again when it returns, warm unless the side is still cold, and a warm one is counted in
``RETRAINS`` and raises interrupt bit 3 as a warm retrain does. In reset phy_tx_data is zero,
no beat is presented and no tick is given.

Status
~~~~~~

``STATUS`` shows the state, the link, whether our receiver is trained and whether the last
training found reversed lanes. ``LANE_FAIL`` shows the lanes at fault in the last training and
is 0 after a pass. Interrupt bits 0 and 1 are raised when the link comes up and goes down, and
bit 2 when training fails or the partner does not get ready in time.

Flush
-----

A flush (see Cold restart above) acts on the link layer of each side as follows:

* The sender drops its unacknowledged flits (counted), clears its request queue and restarts
  its sequence numbers, request numbers and slot indices at 0.
* The flit being assembled is emptied and its slots are lost. The sender's ingress discards
  the rest of every cell whose first byte had left the ingress, acknowledged or not, so that
  the far end never sees a cell without its head. Only bytes not yet taken into a flit stay in
  the ingress queues.
* Each receive buffer keeps only its slots before the first gap (the run of valid entries from
  its read pointer) and drops the rest. New indices are placed from the entry after the kept
  slots (``B_c`` becomes the read pointer plus the number kept), and the credit return restarts
  at the free space, the depth less the kept slots, because kept slots may still wait for a
  stalled client.
* The cell being delivered that can no longer be completed is closed with ``tuser`` set on its
  last beat: on the last kept byte if the kept slots end inside a cell, or on an empty beat
  (``tkeep`` zero, ``tlast`` and ``tuser`` set) if all of its bytes have already left.
* The receiver restarts E, the frontier, both maps and its request numbers at 0.

Registers
---------

The register block is an APB3 slave with 32-bit registers at byte addresses. ``pready`` is
low while ``rst_n`` is low and high in every other cycle, so every access completes in its
first access cycle with no wait states. An access to an address that is not in the map
completes with ``pslverr`` high, reads 0 and writes nothing. That includes an address whose
bits 1:0 are not zero. Writes to read-only registers and to reserved bits are ignored without
an error, and reserved bits read 0.

A write takes effect at the end of its access cycle, and the units use the new value from the
next cycle on. A read returns the value held during its access cycle, before any update made
at the end of that cycle. ``prdata`` is 0 in every cycle that is not the access cycle of a
read of a mapped address.

The block registers every event from the units and every per-flit result of the FEC decoder
on entry. A counter, an ``INT_STATUS`` or ``LANE_STATUS`` bit or a ``LANE_WINDOW`` count is
therefore updated at the end of the cycle after the one in which the unit raised the event,
and reads the new value from the cycle after that. For example, a replay timeout raised by the
retry RX in cycle ``t`` is seen by a read whose access cycle is ``t + 2`` or later.

Access types are RO (read only), RW (read and write), W1C (a 1 written to a bit clears it)
and WC (a counter that reads its value and is cleared by a write of any data).

Register map
~~~~~~~~~~~~

================  ======================  ======  ============  ==============================================
Address           Name                    Access  Reset         Description
================  ======================  ======  ============  ==============================================
0x000             ``ID``                  RO      0x4B504C4B    Block identifier ("KPLK")
0x004             ``VERSION``             RO      0x00010000    Version 1.0
0x008             ``CTRL``                RW      0x00000001    Link enable and two commands, see below
0x00C             ``STATUS``              RO      n/a           Link controller status, see below
0x010             ``INT_STATUS``          W1C     0x00000000    Interrupt status, see Interrupts
0x014             ``INT_ENABLE``          RW      0x00000000    Interrupt enables, same bits
0x018             ``LANE_STATUS``         W1C     0x00000000    Bit ``l`` set when RX lane ``l`` reaches
                                                                ``THRESHOLD`` in a window
0x01C             ``WEIGHT``              RW      0x00000101    DRR weights of the cell classes, see below
0x020             ``BUCKET_RATE``         RW      0x00000800    Bits 15:0, control token rate in 1/256 byte
                                                                per cycle
0x024             ``BUCKET_DEPTH``        RW      0x00000200    Bits 15:0, control bucket depth in bytes
0x028             ``REQUEST_TIMEOUT``     RW      0x00000100    Bits 15:0, cycles from a request to the
                                                                re-request of a flit still missing
0x02C             ``REPLAY_TIMEOUT``      RW      0x00000400    Bits 15:0, cycles without progress of E
                                                                before the requested map is cleared
0x030             ``RETRAIN_LIMIT``       RW      0x00000010    Bits 15:0, consecutive rejected flits that
                                                                start a retrain
0x034             ``WINDOW``              RW      0x00001000    Bits 23:0, window length in decoded flits
0x038             ``THRESHOLD``           RW      0x00000400    Bits 15:0, corrected bytes of one lane in a
                                                                window that raise its event
0x080 + 4l        ``LANE_CORRECTED[l]``   WC      0             Corrected bytes of RX lane ``l`` since reset
                                                                or its last clear, ``l`` from 0 to 3
0x090 + 4l        ``LANE_WINDOW[l]``      RO      0             Bits 15:0, corrected bytes of RX lane ``l``
                                                                in the current window
0x100             ``UNCORRECTABLE``       WC      0             Uncorrectable codewords
0x104             ``RX_FLITS``            WC      0             Flits received in flit mode and judged by
                                                                the flit RX, accepted or rejected
0x108             ``CRC_REJECTS``         WC      0             Flits rejected by the CRC-64 after correction
0x10C             ``FEC_REJECTS``         WC      0             Flits rejected for an uncorrectable codeword
0x110             ``TX_DATA``             WC      0             New DATA flits sent
0x114             ``TX_REPLAYS``          WC      0             Replayed flits sent
0x118             ``RX_DATA``             WC      0             New DATA flits accepted and placed
0x11C             ``RX_DUPLICATES``       WC      0             Accepted DATA flits dropped as duplicates
0x120             ``REQ_SENT``            WC      0             New replay requests made by our RX
0x124             ``REQ_QUEUED``          WC      0             Requests of the far end taken into our
                                                                request queue
0x128             ``REQ_DROPPED``         WC      0             Requests of the far end dropped, because the
                                                                queue was full or the flit acknowledged
0x12C             ``REQ_TIMEOUTS``        WC      0             Request timer ticks that cleared at least
                                                                one requested mark
0x130             ``REPLAY_TIMEOUTS``     WC      0             Requested maps cleared after
                                                                ``REPLAY_TIMEOUT``
0x134             ``RETRAINS``            WC      0             Warm retrains started
0x138             ``COLD_RESTARTS``       WC      0             Cold restarts started
0x13C             ``FLUSH_DROPPED``       WC      0             Unacknowledged flits dropped by flushes
0x140             ``ACK_ERRORS``          WC      0             Acks of a flit never sent
0x144             ``REQ_ERRORS``          WC      0             Requests for a flit never sent
0x148             ``SEQ_ERRORS``          WC      0             Sequence numbers out of range
0x14C             ``PLACE_ERRORS``        WC      0             Slots placed into a valid entry
0x150             ``CREDIT_ERRORS``       WC      0             Credit returns beyond the far buffer
================  ======================  ======  ============  ==============================================

Every counter is 32 bits wide, saturates at 0xFFFFFFFF and keeps counting through retrains and
cold restarts. Only a reset, a write to the counter or the clear command (``CTRL`` bit 2)
clears it. A counter can step by more than one in a cycle. ``UNCORRECTABLE`` and each
``LANE_CORRECTED`` add up to 8 per flit, ``REQ_QUEUED`` and ``REQ_DROPPED`` up to 2 (the two
requests of one header), and ``FLUSH_DROPPED`` up to 128 at one flush.

``TX_REPLAYS`` can be lower than ``REQ_QUEUED``, because a queued request whose flit is
acknowledged before it is served is skipped. The five error counters match the kinds in
Protocol errors, and each error also raises ``INT_STATUS`` bit 5.

``REQUEST_TIMEOUT``, ``REPLAY_TIMEOUT``, ``RETRAIN_LIMIT``, ``WINDOW`` and ``THRESHOLD`` use a
written 0 as 1 and read back the 0 that was written. The weights are passed on as written,
and the class arbiter takes a weight of 0 as 1.

Register fields
~~~~~~~~~~~~~~~

================  ======  ======================  ====================================================
Register          Bits    Field                   Meaning
================  ======  ======================  ====================================================
``CTRL``          0       ``ENABLE``              Link enable. Clearing it takes the link to
                                                  DISABLED, and setting it again starts training.
``CTRL``          1       ``RETRAIN``             A write of 1 raises the retrain command for the
                                                  one cycle after the write. Reads 0.
``CTRL``          2       ``CLEAR_COUNTERS``      A write of 1 clears every WC register at the end
                                                  of the access cycle. Reads 0.
``STATUS``        2:0     ``STATE``               Link state, as in Link states: 0 disabled,
                                                  1 training, 2 ready, 3 countdown, 4 flit
                                                  mode, 5 training for a warm retrain, 7 down
``STATUS``        3       ``LINK_UP``             Link up
``STATUS``        4       ``RX_REVERSED``         RX lanes found in reversed order
``STATUS``        5       ``RX_TRAINED``          RX trained
``STATUS``        11:8    ``LANE_FAIL``           Bit ``l`` set while RX lane ``l`` fails training
``WEIGHT``        7:0     ``CELL0``               DRR weight of cell class 0
``WEIGHT``        15:8    ``CELL1``               DRR weight of cell class 1
``LANE_STATUS``   3:0     ``LANE``                Bit ``l`` for RX lane ``l``
================  ======  ======================  ====================================================


Note that a write to ``CTRL`` always writes the enable bit, so software that retrains or clears
the counters writes bit 0 as 1 in the same write (0x3 or 0x5) to keep the link enabled. The
``STATUS`` bits are read live from the link controller. ``BUCKET_RATE`` 0x800 is 8 bytes a
cycle, one eighth of the link.

Interrupts
~~~~~~~~~~

A bit of ``INT_STATUS`` is set by its event and stays set until software writes 1 to it.
``irq`` is high while any bit is set in both ``INT_STATUS`` and ``INT_ENABLE``, and low while
``rst_n`` is low.

====  ======================  ================================================================
Bit   Name                    Set when
====  ======================  ================================================================
0     Link up                 The link comes up
1     Link down               The link goes down
2     Training failed         Training fails on a lane (see ``STATUS`` bits 11:8)
3     Retrain                 A warm retrain starts, as counted in ``RETRAINS``
4     Cold restart            A cold restart starts, as counted in ``COLD_RESTARTS``
5     Protocol error          Any of the five protocol errors is found
6     Uncorrectable           A decoded flit has at least one uncorrectable codeword
7     Threshold               Any RX lane reaches ``THRESHOLD`` in a window
8     Request timeout         A flit is re-requested after ``REQUEST_TIMEOUT``
9     Replay timeout          The requested map is cleared after ``REPLAY_TIMEOUT``
====  ======================  ================================================================

Lane statistics
~~~~~~~~~~~~~~~

The FEC decoder reports once per decoded flit how many bytes it corrected on each lane (0 to
8), whether the flit is then accepted or not. Each lane adds these to its lifetime counter
``LANE_CORRECTED[l]`` and to its windowed count ``LANE_WINDOW[l]``, which saturates at
0xFFFF.

Windows are tumbling and counted in decoded flits. A window ends with the flit that brings the
number of flits counted in it to ``WINDOW`` or more, and that flit is charged to the window it
ends. Every lane's windowed count then restarts at 0. After each flit is added, a lane whose
windowed count is ``THRESHOLD`` or more and that has not raised an event in this window raises
one, which sets its bit in ``LANE_STATUS`` and ``INT_STATUS`` bit 7. So a lane raises at most
one event a window, and the two status registers are cleared separately.

For example, with ``WINDOW`` at 4 and ``THRESHOLD`` at 10, let lane 0 correct 3, 3, 3 and 1
bytes in the four flits of a window. ``LANE_WINDOW[0]`` reads 3, 6 and 9 after the first three
flits. The fourth brings the count to 10, raises the event and ends the window, so
``LANE_WINDOW[0]`` reads 0 after it. Had the lane corrected 8 bytes in each flit, it would have
raised its event at the second flit and at no other flit of that window.

A write to ``WINDOW`` or ``THRESHOLD`` acts from the next flit and does not restart the window.
Windows run from reset and are not restarted by retrains or cold restarts.

Register collisions
~~~~~~~~~~~~~~~~~~~

+---------------------------------------+--------------------------------------------------------------+
| Case                                  | Outcome                                                      |
+=======================================+==============================================================+
| A counter is read in the cycle its    | The read returns the old value. The next read shows the      |
| increment lands                       | increment.                                                   |
+---------------------------------------+--------------------------------------------------------------+
| A counter is cleared, by its own      | The counter becomes that increment, for example 2 for        |
| write or by ``CTRL`` bit 2, in the    | ``REQ_QUEUED`` after both requests of a header were queued.  |
| cycle its increment lands             |                                                              |
+---------------------------------------+--------------------------------------------------------------+
| Several events add to one counter in  | All of them are added, for example 8 to ``UNCORRECTABLE``    |
| one cycle                             | for a flit with 8 uncorrectable codewords.                   |
+---------------------------------------+--------------------------------------------------------------+
| An increment would take a counter     | The counter holds at 0xFFFFFFFF until it is cleared.         |
| past 0xFFFFFFFF                       |                                                              |
+---------------------------------------+--------------------------------------------------------------+
| An ``INT_STATUS`` or ``LANE_STATUS``  | The bit stays set.                                           |
| bit is cleared in the cycle its event |                                                              |
| sets it                               |                                                              |
+---------------------------------------+--------------------------------------------------------------+
| Two protocol errors of different      | Each is counted in its own counter, and ``INT_STATUS`` bit 5 |
| kinds in one cycle                    | is set once.                                                 |
+---------------------------------------+--------------------------------------------------------------+
| A lane reaches ``THRESHOLD`` with the | The event is raised. The flit is charged to the window it    |
| flit that ends a window               | ends, and the lane's count restarts at 0 after it.           |
+---------------------------------------+--------------------------------------------------------------+
| A lane is still at or over            | No further event in that window. The next window can raise   |
| ``THRESHOLD`` at later flits of the   | one again.                                                   |
| same window                           |                                                              |
+---------------------------------------+--------------------------------------------------------------+
| ``WINDOW`` is written below the       | The window ends with the next decoded flit, which is charged |
| number of flits already counted in    | to it.                                                       |
| the window                            |                                                              |
+---------------------------------------+--------------------------------------------------------------+
| ``THRESHOLD`` is written at or below  | That lane raises its event at the next decoded flit, even if |
| the count of a lane that has not      | the flit corrected nothing on it.                            |
| raised an event in this window        |                                                              |
+---------------------------------------+--------------------------------------------------------------+
| ``LANE_CORRECTED[l]`` is cleared in   | The counter becomes that flit's corrected bytes on lane      |
| the cycle a flit's bytes for lane     | ``l``.                                                       |
| ``l`` land                            |                                                              |
+---------------------------------------+--------------------------------------------------------------+
| ``CTRL`` is written with bit 1 set    | Both act. The enable follows bit 0 and the retrain command   |
| and bit 0 clear                       | is raised in the next cycle, so write 0x3 to retrain an      |
|                                       | enabled link. The disable is taken at the next set boundary. |
|                                       | If the command comes before that boundary, the restart is    |
|                                       | taken there first and counted as usual, ``STATE`` reads 5    |
|                                       | (1 if cold) for one cycle, and the side is Disabled from the |
|                                       | next cycle. A command in the boundary cycle is dropped.      |
+---------------------------------------+--------------------------------------------------------------+
| A configuration register is written   | The new value acts from the next cycle.                      |
| while in use                          |                                                              |
+---------------------------------------+--------------------------------------------------------------+

Unit structure
--------------

The block reuses these adapter units unchanged: the class arbiter ``kor_class_arb`` with the
cell and control packers, the egress realigners ``kor_cell_unpack`` and ``kor_ctrl_unpack``,
the RAM wrappers ``kor_ram_1rw`` and ``kor_ram_1r1w``, and the FIFO ``kor_class_fifo``. The
arbiter's credit counts and pool parameters are the adapter's, with the pools set to
``RX_CELL_SLOTS`` and ``RX_CTRL_SLOTS``, and the slot index of each class is counted by the
retry TX as slots are taken. No shared unit had to change.

================ ========================= =================================================
Unit             Module                    Job
================ ========================= =================================================
Class arbiter    ``kor_class_arb``         Ingress packing, token bucket, DRR, TX credits
Retry TX         ``kor_plink_retry_tx``    Sequence numbers, replay RAM, acks, request
                                           queue, choice of replay, new flit or NOP
Flit TX          ``kor_plink_flit_tx``     Header, CRC-64, RS check symbols, lane striping
Link control     ``kor_plink_link_ctrl``   Training sets, link state, retrain, cold restart
Deskew           ``kor_plink_deskew``      Lock, marker search, lane delays, lane order
FEC decoder      ``kor_plink_fec_dec``     Syndromes, locate, correct, lane statistics
Flit RX          ``kor_plink_flit_rx``     CRC-64 verdict, header decode
Retry RX         ``kor_plink_retry_rx``    Classification, maps, ack, requests, timers
RX class buffers ``kor_plink_rx_buf``      Placement by index, in-order read, credit counts,
                                           egress
Registers        ``kor_plink_apb_regs``    APB3 registers, counters, lane statistics, irq
================ ========================= =================================================

Memories
--------

================== =============================================== ====================
Memory             Contents                                        Wrapper
================== =============================================== ====================
Replay payload     128 flits of 4 slots, 512 words of 512 bits,    ``kor_ram_1rw``
                   word ``4 * (seq mod 128) + k`` for slot ``k``
Replay descriptors 128 entries of the four 32-bit descriptors      ``kor_ram_1rw``
Cell buffers       ``RX_CELL_SLOTS`` slots of 512 bits, and their  ``kor_ram_1r1w``
                   15-bit slot records, for each cell class
Control buffer     ``RX_CTRL_SLOTS`` slots of 512 bits, its slot   ``kor_ram_1r1w``
                   records in flops
================== =============================================== ====================

The payload RAM has one port. A new flit is written in its own flit time and a replay is read
in its own flit time, so the two never meet. Valid bits of the receive buffers are in flops.

Targets
-------

These are the block's targets, measured through two ``kor_plink`` instances joined by the
testbench's channel model. The README gives each measured figure with the make target that
measured it.

======================================== ========================================================
Figure                                   Target
======================================== ========================================================
Payload rate                             204.8 Gb/s each way
Utilization, no errors, both cell ports  At least 95%
saturated, channel of 16 and of 64
cycles
Utilization, no errors, one cell port    At least 95%
alone, random cells of 64 to 1,518
bytes, 64-cycle channel
FEC                                      Every flit with at most one bad byte in each codeword is
                                         delivered with no replay, including every burst of up to
                                         57 bits on one lane; corrections match reedsolo
Utilization, 1% of flits made            At least 90%, every byte once and in order
uncorrectable at random, both cell ports
saturated, 64-cycle channel
Utilization, random bit errors at 1e-5   At least 95%
on every lane, 64-cycle channel
Loss recovery                            The lost flit arrives at most 2 x channel + 64 cycles
                                         after the first good flit behind it
Isolation across a loss                  Cell 1 and control slots sent behind a lost flit that
                                         holds only cell 0 slots never wait at the receiver for
                                         its replay. They are delayed only by the replays of that
                                         flit sent ahead of them, 4 cycles for each
Fairness                                 Each cell class within 2% of its weight share over
                                         10,000 flits, control at its cap, with no errors and at
                                         1% uncorrectable flits, weights up to 7:1 included
Control latency                          At most 32 + channel cycles port to port (48 at a
                                         16-cycle channel), saturated cells
Clock                                    400 MHz, ASAP7, layout at WC and BC
======================================== ========================================================

Utilization is payload bytes delivered at the receiving ports over the payload capacity of the
flits in the same time (256 bytes every 4 cycles). One cell port carries at most one beat a
cycle, so alone it reaches the link rate only with full beats, and random cells of 64 to 1,518
bytes fill about 96% of them (65-byte cells about half). Control latency is measured as in the
adapter, from the acceptance of a message's last beat at the sending port to the first beat of
that message at the receiving port. For loss recovery a flit arrives when its last beat reaches
the receiver's PHY input, and the time runs from the arrival of the first accepted flit sent
after the lost one to the arrival of the first accepted copy of the lost one. Shares within 2%
are within 2% of the share itself (0.875 within 0.0175 at 7:1).

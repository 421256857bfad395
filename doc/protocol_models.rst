Protocol models
===============

The replay, credit and map-switch rules of the link are model-checked in
Murphi with rumur, an explicit-state model checker. There are two models. The
first treats the link as messages between two ends and checks that every byte
arrives once and in order through losses, map changes, retrains and restarts.
The second follows the retry transmitter cycle by cycle around its one-port
replay RAM and checks that no replay entry is overwritten or read at the wrong
time. Both are kept at the smallest sizes at which requests still collide.

``make -C model`` translates each model to C, compiles it with
``cc -O2 -mcx16`` and runs it. A run fails when the model reports an error, a
deadlock, a liveness violation or a cover property that was never reached, or
when it runs for more than five minutes (``LIMIT``, in seconds). Output goes to
``build/model`` unless ``BUILD`` is set. The models are not part of CI.

Link protocol model
-------------------

``model/kor_link.m`` follows one direction of the link. End A sends cells to
end B. B's flits back to A carry no data, only the link record (ack, NAK, NAK
epoch and the cumulative credit counts) and the sideband MAP_REQ, and A's flits
carry the map acknowledgement in their record. Each direction is a FIFO
channel. Every flit that is sent is also received, in order, because the lanes
always deliver words, so a loss is a flit that the receiver rejects. On arrival
each flit is judged accepted, rejected with a usable link record, or rejected
outright, and a flit sent on a map other than the receiver's is never accepted.

Cells are small numbered items. Class 0 sends a cell of two chunks and then a
cell of one, class 1 sends a single one-chunk cell, and a flit carries one
slot, which holds one chunk. The checker at B's egress compares each delivered
chunk with the next one expected for its class.

The lane map is abstracted to a version number that both ends must agree on at
the flit where it changes. B decides a repair at any time in flit mode and picks
the switch flit ``LEAD`` flits ahead. A same-width repair sends MAP_REQ at
once, and a width change first waits for the management acknowledgement. Flit
numbers are kept relative to the next flit B will receive, so that A can tell
whether a request is in time or late exactly as the specification describes.
B keeps sending the request after its switch flit until the map acknowledgement
reaches it or the link trains, and a copy sent after the switch flit reaches A
as a late request. While the request is unanswered, B holds off its retrain on
rejected flits for ``LATE`` flits after the switch flit.

Training is one step. Once both ends are training, the channels are emptied,
both maps are set to the map B asks for, and the link comes up. If either end
is cold, both flush first. A cold restart of an end returns its link state to
the reset values and puts it into training. A's client then offers its next
whole cell, and B's client loses the cell it was receiving.

The sizes are reduced as follows.

=================================  ==============  ==========================
Quantity                           Design          Model
=================================  ==============  ==========================
Replay entries                     32              2
Sequence numbers                   256             6
NAK epochs                         256             3
RX buffer, cell 0 / cell 1         128 slots       2 / 1 slots
Credit counts                      12 bits         modulo 3
Slots per flit                     4               1
Classes                            3               2 (cell 0, cell 1)
``LEAD``                           64 flits        1 flit
Hold after the switch flit         64 flits        1 flit (``LATE``)
Flits in flight each way           about 4         1
Repairs, retrains, restarts        any number      at most one of one kind
=================================  ==============  ==========================

The sequence modulus is a multiple of the window and above twice the window,
as 256 is for 32.

The model checks these properties in every reachable state:

* A replay entry is held exactly by the flits between ``oldest`` and
  ``next_seq``. A new flit never takes an entry that is still held, and a replay
  never reads a free one.
* The replay pointer stays inside the window.
* Every chunk leaves B once and in order. After a cold flush B may skip
  exactly the cells that the flush rules drop, a cut cell is closed before the
  next cell starts, and no cell starts without its head.
* Credits are conserved. For each class, the credit A still holds, the slots
  on their way to B, the slots in B's buffer and the credit not yet seen by A
  add up to the pool, B's buffer never overflows, and A never sees more credit
  than the pool.
* Every sequence number B receives lies within one window of ``expected``.
* Every ack is inside A's window, so no retry protocol error occurs.
* Once the link is idle, nothing has been lost.

Deadlock is checked by rumur. Liveness is checked as the property "every cell
eventually leaves B": from every reachable state some path leads to a state in
which A has sent everything, all of it has been acknowledged and B's buffers
are empty. Cover properties show that the runs reach the collisions that
matter (a full window, a rewind while the RX still asks, a map mismatch in
flit mode, a request in flight after its switch flit, a late same-width request
applied by A with no retrain, a hold that ran out with the request unanswered,
a late width change, a cut in the RX buffer, cells dropped by a flush, and a
warm retrain with flits unacknowledged).

Timers are modelled as able to expire whenever no flit is in flight, because
both are several round trips long. ``RETRAIN_LIMIT`` is modelled only through
its lasting cause, a map mismatch once the hold after the switch flit has
ended. The retrain can then happen at any time while the maps differ, so a late
copy of the request that reaches A first and a retrain that comes first are
both searched. A run of random losses long
enough to reach the limit looks the same as a management retrain, which has its
own run.

The model runs once per scenario. The Makefile sets the scenario constants.

================  ======================================================
Run               Events
================  ======================================================
``traffic``       Losses only, timers on
``no_timers``     Losses only, both timers off, so NAK epochs alone recover
``repair``        One same-width repair
``half_width``    One width change with its management acknowledgement
``retrain``       One management retrain at either end
``reset``         One cold restart of either end
================  ======================================================

The model leaves out data in the B to A direction, the control class and its
token bucket, the arbitration order (any eligible class may be picked), slot
packing, the flit counter check, training itself, link down, a second repair,
and combinations of events within one run.

Retry pipeline model
--------------------

``model/kor_retry_pipe.m`` fires one rule per clock cycle. It holds the holding
register, the replay RAM (one port, one slot per access), the entry owners,
``next_seq``, ``oldest``, the replay pointer, the write sequencer and the read
stage. In each cycle the inputs are how many flits an arriving ack releases
and whether a rewind takes effect (a NAK of a new epoch, the ack timer or a
switch flit all rewind to ``oldest`` after the ack of the same record). Each
slot holds a token made of its flit's sequence number and slot index, so a slot
written to or read from the wrong place is caught.

A hand-off every 4 cycles, a window of 4 entries and 16 sequence numbers are
modelled. The model checks that the RAM port takes one access per cycle, that
no entry is read while it is written, that a new flit never takes an entry
still held, that no replay reads a free entry, that every replayed slot holds
the data of its own flit and slot, and that new flits keep flowing. Cover
properties show an entry taken in the cycle its ack frees it, an ack that
passes the replay pointer, a rewind while a flit is being read back, and a
replayed flit at the hand-off.

The timing checked is this. A new flit handed off in cycle ``H`` writes slot
``k`` in cycle ``H + k``, straight from the holding register, and the holding
register takes its next slot ``k`` in the same cycle. A replayed flit for the
hand-off in cycle ``H + 4`` is read in cycles ``H`` to ``H + 3``, one slot per
cycle, and those reads start only in a hand-off cycle that does not send a new
flit. For example, with a rewind to flit 0 that takes effect in cycle 5:

=====  ==============================  ==========================
Cycle  Hand-off                        RAM port
=====  ==============================  ==========================
0      flit 0, new                     write flit 0 slot 0
1-3                                    write flit 0 slots 1 to 3
4      flit 1, new                     write flit 1 slot 0
5-7    (rewind takes effect in 5)      write flit 1 slots 1 to 3
8      NOP                             read flit 0 slot 0
9-11                                   read flit 0 slots 1 to 3
12     flit 0, replayed                read flit 1 slot 0
=====  ==============================  ==========================

Results
-------

These are the results of ``make -C model`` on an 8-thread machine that was
shared with other jobs at the time. The whole set took 5 minutes 37 seconds,
and every run passed. Time includes the liveness check, which takes about as
long as the search itself.

=========================  ==========  ===========  =======
Run                        States      Time (s)     Result
=========================  ==========  ===========  =======
``kor_link`` traffic          340,431           12  passed
``kor_link`` no_timers        301,937           10  passed
``kor_link`` repair         5,015,150          121  passed
``kor_link`` half_width     4,831,946           76  passed
``kor_link`` retrain        2,148,065           50  passed
``kor_link`` reset          1,405,447           28  passed
``kor_retry_pipe``              8,335            0  passed
=========================  ==========  ===========  =======

The repair and half_width runs grew with the repeated request and the hold
after the switch flit (from 4,201,533 and 4,369,927 states). The other runs
have no repair and are unchanged.

Counterexamples
---------------

Each counterexample below is also a test of the top-level testbench:
``test_ack_arrives_as_timer_rewinds`` (1), ``test_lost_map_requests_end_in_warm_retrain``
(2) and ``test_partner_reset_while_width_change_waits`` (3) in the run ``models``, and
``test_rewind_while_flit_is_written`` and ``test_replay_of_flit_handed_off_before_rewind``
(4 and 5) in the run ``rewind`` (``make -C dv models rewind``). All five pass.

Counterexample 1: one DATA flit (sequence 0) is sent and accepted, and B's ack
for it is on its way back when A's ack timer rewinds A to ``oldest``, flit 0.
The ack then arrives. Expected: the rewind has nothing left to resend, and the
next flit is new data or a NOP. Seen: the replay pointer still pointed at flit
0, whose entry the ack had just freed, so the next hand-off read a free entry.
This taught us that an ack must also move the replay pointer. An ack that frees
flits the replay has not resent yet moves the pointer to the new ``oldest``.
The test sends a flit, delays the ack until the TX timer has fired, and checks
that no flit older than ``oldest`` is sent and that every byte arrives once.

Counterexample 2: B decides a same-width repair, and every B to A flit that
carries the MAP_REQ is lost until B's switch flit has passed. Expected: traffic
resumes on the new map. Seen, with the retrain on ``RETRAIN_LIMIT`` rejected
flits taken out: B stops sending the request once its switch flit has passed,
A never learns of it, and every A to B flit is rejected for good. At first the
link recovered only through that retrain, which costs a warm retrain for a
request that was merely late. The rule is now that B repeats the request after
its switch flit until the acknowledgement or training, A applies the first copy
it takes as a late request, and the rejected-flit count stays held for up to 64
flits after the switch flit while the request is unanswered. With the retrain
on rejected flits taken out again, the repair run now passes (3,608,840 states,
124 s), while the earlier rule still fails its liveness property in the same
setting. The retrain stays for a request that never gets through. The test
wipes every MAP_REQ of a spare repair for good and checks that one warm retrain
follows, after the 64-flit hold, and that no byte is lost or duplicated. B
retrains 694 cycles after the lane died (``make -C dv models``), against about
430 cycles before the hold was extended.

Counterexample 3: B waits for the management acknowledgement of a width change
when A restarts cold. Expected: B follows A into training and the link comes
up. Seen, with the retrain held while the acknowledgement is pending, as the
architecture first had it: B stays in flit mode and never retrains, so both
directions stay down until software writes ``MGMT_ACK``. The specification now
starts a retrain on training sets seen in flit mode in every state, which is
how the model runs. The test resets one adapter while the other has a width
change pending, writes no acknowledgement, and checks that the link comes back
at full width on the old map.

Counterexample 4: with the replay RAM written in the four cycles after the
hand-off, a new flit 0 is handed off in cycle 0 and a rewind to flit 0 takes
effect in cycle 4, so the read of flit 0 for the hand-off in cycle 8 starts in
cycle 4. Expected: flit 0 is replayed in cycle 8. Seen: the write of slot 3 and
the read of slot 0 of the same entry both need the one RAM port in cycle 4, and
the read would see the entry half written.

Counterexample 5: the same stimulus with a RAM of two ports. Expected: the
replayed flit 0 carries the slots of flit 0. Seen: it carries the slots of flit
1. The holding register takes slot ``k`` of the next flit in cycle ``H + k``,
one cycle before the write of slot ``k`` reads it. The fix is to write slot
``k`` in cycle ``H + k``, as the timing above shows, or to copy the flit into a
staging register at the hand-off. The test for counterexamples 4 and 5 loses one
flit and sweeps the channel delay over four consecutive values, so that the
rewind takes effect in each cycle of the flit period in turn, and it checks
every replayed payload.

To show that the checker can fail, the ``reset`` run was also run with each of
three flush rules taken out. Without the ingress discard B delivers the tail of
a cell without its head, without the cut the last cell never closes, and with
the credits restarted at the pool instead of the free space the credit
conservation fails.

Choices
-------

Writing the models made us settle these rules.

* An ack that frees flits ahead of the replay pointer moves the pointer to the
  new ``oldest``.
* The sequence number of a replayed flit is fixed when its reads start. If an
  ack or a rewind arrives meanwhile, the flit is still sent, as a harmless
  duplicate. The RAM entry cannot change under it, because reads and writes
  never share a flit period.
* A rewind that takes effect after the hand-off cycle costs one NOP before the
  first replayed flit, since reads start only at a hand-off.
* A flit accepted by a waiting RX and stamped with the current NAK epoch opens
  a new epoch when it is not the expected DATA flit. That includes a duplicate.
* A takes MAP_REQ only from accepted flits. A repeat of a request that is
  pending or applied is ignored. From the time it takes a request, A sends the
  map acknowledgement in every record until the next training.
* B keeps sending its request after the switch flit, and every copy sent after
  it reaches A as late. A request that A takes late is applied at A's next flit
  boundary with a rewind, exactly as a late request always was.
* The map acknowledgement ends the request and the hold from any record that B
  can read, so also from a rejected flit whose link record passes. The hold
  after the switch flit counts the flits B receives, accepted or not.
* ``LATE`` is 1 flit in the model. That is the smallest hold after which both a
  late copy applied inside the hold and a hold that runs out unanswered are
  reached, and both cover properties show it.
* A rewinds to its oldest unacknowledged flit whenever its map changes at a
  flit boundary, so also for a late same-width request.
* At link-up after training both ends use the map B asks for. A pending switch
  is dropped, and B keeps its NAK state through a warm retrain.
* A truncation cut sits in the class stream after the buffered bytes of the cut
  cell. It takes no buffer slot and no credit, so the credit count restarts at
  the pool less the slots still buffered.
* After a cold flush B delivers the slots still in its buffer, then the cut,
  then A's cells from the first cell whose head had not left the ingress.

Protocol models
===============

The replay, credit and map-switch rules of the adapter's link are model-checked in
Murphi with rumur, an explicit-state model checker. There are two models. The
first treats the link as messages between two ends and checks that every byte
arrives once and in order through losses, map changes, retrains and restarts.
The second follows the retry transmitter cycle by cycle around its one-port
replay RAM and checks that no replay entry is overwritten or read at the wrong
time. Both are kept at the smallest sizes at which requests still collide.
The training handshake of both adapters has a model of its own, which steps
once per training set.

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
  it reaches A as late. A request that A takes late is applied at a later flit
  boundary of A with a rewind, in the model at the next one.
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

Training handshake
------------------

``model/kor_train.m`` follows both adapters through training with the epoch and
echo of Training in the specification. It steps once per training set, so a
step is 4 cycles. In each step both TXs put one set or one flit on the lanes,
each channel moves on by one place, both RXs read what arrives, and both TXs
take their next state at the set boundary. Each direction is a pipeline of
``DELAY`` sets.

Each side holds its TX state (TRAIN, READY, COUNTDOWN with its value, FLIT),
its RX state (training, trained, flit mode), its epoch, the epoch of the last
set it read, the ready count with the partner epoch of its run, the echo of its
countdown, and the arm of its flit start with the sets left before flit 0. A
set carries its state, countdown value, epoch and echo. The model follows the
rules of Training and Retrain in the specification for the ready count, the
arm and disarm of the flit start, the return to READY on a set of another
epoch, and the retrain on training sets seen in flit mode. An RX armed by a
set with countdown value ``k`` enters flit mode ``k + 1`` sets later.

The environment can give up to ``RETRAINS`` retrain commands (3 in the runs)
to either side between any two steps, and it can stop at any time. Nothing
else in the model is chosen, so once no command is left every state has
exactly one successor.

The model checks these properties:

* An RX that is armed or in flit mode was armed by a countdown that answers
  its current training. Checker fields beside the epoch and echo carry the
  training count modulo 8, so a countdown that answers a training four back is
  told apart from one that answers the current training.
* There are never more retrains on training sets seen in flit mode than
  commands. A restart therefore causes at most one restart of the partner.
* "The link comes up once the commands are used up" (liveness). From every
  state the model can reach one with no command left, both TXs and both RXs in
  flit mode and only flits on both channels. A state with no command left has
  one successor, so every run ends there, whatever the commands were and
  whenever they came.

A link that has come up never changes again, and rumur would report that as a
deadlock, so deadlock detection is off for this model. A run that stops
anywhere else fails the liveness property. Cover properties show that the runs
reach a countdown of an earlier training that is ignored, a disarmed flit
start, a TX back in READY from flit mode, an RX armed by a countdown whose
sender has restarted since, a partner that follows into training, and commands
with the link up and during the partner's countdown.

The model is simplified as follows.

=================================  ==================================  ================================
Quantity                           Design                              Model
=================================  ==================================  ================================
Time step                          1 cycle                             1 set (4 cycles)
RX training                        lock, lane search, deskew, settle   6 sets in a row (``FOUND_SETS``)
Training sets seen in flit mode    4 lanes in 8 consecutive cycles     2 sets in a row (``SEEN_SETS``)
Channel delay                      any, per direction                  ``DELAY`` sets, both directions
Set phase of the two sides         free                                the same
Retrain commands                   any number                          at most 3 (``RETRAINS``)
=================================  ==================================  ================================

Every set arrives with a good check byte. The model leaves out lanes, masks,
width and reversal, the cold flag and the flush, DOWN, the 8192-cycle training
timer, the other causes of a retrain, and the set index, because the RX counts
the sets to flit 0 instead.

Results of the training model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These are the results of the targets ``kor_train_delay_8`` and
``kor_train_delay_16`` of ``make -C model`` (``make -C model train`` runs them
alone), on an 8-thread machine that was shared with other jobs at the time.
Time includes the liveness check, which takes nearly all of it.

==============================  ===================  ==========  ========  =======
Run                             Delay each way       States      Time (s)  Result
==============================  ===================  ==========  ========  =======
``kor_train`` delay_8           8 sets (32 cycles)      231,802        18  passed
``kor_train`` delay_16          16 sets (64 cycles)   1,770,244       119  passed
==============================  ===================  ==========  ========  =======

With 3 commands the model also passes at every delay from 3 to 12 sets and at
20 and 24 sets. The last two took 347 and 602 seconds, so they are not in
the Makefile. With 2 commands it passes at 8 and 16 sets with ``FOUND_SETS``
set to 1, 4, 12 or 20 and with ``SEEN_SETS`` set to 1 or 3.

With ``RETRAINS`` set to 4 the first invariant fails at 8 and at 16 sets, as
the specification expects when one side restarts four times between a set it
sends and the answer to it. In the trace at 8 sets, B gets commands in sets
19, 23, 27 and 28, while A counts down on B's READY sets of epoch 0. B is back
at epoch 0 in its fifth training when that countdown arrives, and it arms on
it. With that invariant taken out the liveness property fails as well.
Four commands to A in one set, while both TXs send countdown value 0, put A's
RX into flit mode on B's old countdown after it has read only 3 of its sets.
A's ready count never reaches 4, so A's TX waits in READY for sets that B
never sends. B's TX stays in flit mode, because A's new training carries the
epoch that B's countdown echoes. Only the 8192-cycle training timer, which
the model leaves out, can end such a stall.

Choices
~~~~~~~

Writing the model made us settle these rules.

* An RX reads sets (epoch, ready count, arm) only once it is trained. The
  design also takes the echo from sets found while its lanes train, so the
  model's first READY sets can echo an older epoch, which only delays the
  partner's count.
* The ready count is cleared at every entry to training, because sets counted
  before it echo the old epoch. The runs pass with the count kept as well.
* The flit start keeps its first arming set. Later COUNTDOWN sets of the same
  countdown do not move it.

Package link
------------

The selective replay of the package link has two models of its own. The first
treats both ends as exchanges of flits and checks that every slot is placed and
delivered once and in order through losses, replays, timer expiries, a warm
retrain and the reset of one end. The second follows the map pipeline of the
retry receiver cycle by cycle and checks that it classifies flits, marks them
and asks for missing ones exactly as the message-level rules do. ``make -C model
plink`` runs only these, and ``make -C model`` runs them with the adapter's.

Selective replay model
~~~~~~~~~~~~~~~~~~~~~~

``model/kor_plink_replay.m`` holds two ends, A and B, each with a retry TX, a
retry RX and one RX buffer per class. A channel each way is a FIFO that
delivers or loses its oldest flit, and a lost flit is a rejected flit, so its
header is lost with it. Every flit carries the fresh header of its sender:
``next_seq``, the ack (E - 1), the two newest requests and the cumulative credit
count of each class. A carries data to B. B sends NOPs, whose headers carry the
acks, requests and credits for A's data, and its own TX and RX run the same
code with nothing to send.

The TX sends a replay whenever its request queue holds a request for an
unacknowledged flit, and otherwise a new DATA flit or a NOP. A new DATA flit
takes one slot of a class that has credit, gives it the next index of that
class and stores it in replay entry ``seq mod WINDOW``. The RX keeps E, the
frontier, the received and requested maps and the request registers as the
specification gives them, and places a new flit's slot into entry
``(base + index) mod DEPTH`` of its class buffer. ``base`` is 0 until a flush.
Each class reader takes its entries in order whenever it likes and returns one
credit per slot.

Slots carry their class and index, and a checker bit that tells the streams
before and after a cold restart apart. The reader of each class compares every
slot with the next index it expects. Every request the RX makes is put into
the header of the next flit its end sends, so each header carries at most one
new request and the newest request is always carried before the next one is
made.

Both timers may expire at any time their condition holds. ``REQUEST_TIMEOUT``
clears the requested mark of any one flit that is still missing, and
``REPLAY_TIMEOUT`` clears the whole requested map while E waits on a missing
flit. A warm retrain empties both channels and clears both requested maps and
both request queues. A reset of one end empties that end's buffers and
restarts its client, flushes the other end's buffers by the rule (slots before
the first gap kept, later slots dropped, the new stream placed after the kept
slots, credits restarted at the free space) and restarts both ends' sequence
numbers, request numbers and slot indices. A TX restarts its credit count at
0 and learns the free space from the first header after the flush.

The sizes are reduced as follows.

================================  ============  =========================
Quantity                          Design        Model
================================  ============  =========================
Sequence numbers                  1,024         8 (4 in three runs)
Unacknowledged flits              128           4 (2 in three runs)
Request numbers                   256           4
TX request queue                  8             2
Slots per flit                    4             1
Classes                           3             2
RX buffer per class               512 or 128    2 slots
Slot index and credit count       4,096         4
Flits in flight each way          about 16      1
Slots sent                        unbounded     2 of class 0, 1 of class 1
================================  ============  =========================

Each run starts from the state a lossless run would have left, with the
sequence numbers two before their wrap (6 of 8, or 2 of 4), the request numbers
at 2 and the slot indices at 3, so that all of them wrap during the run. A
reset restarts them at 0 as the rules say. Only differences of request numbers
enter the rules, so the model keeps every number of a direction relative to
the last number its TX took. That folds states that would differ only in where
the numbers stand.

The model checks these properties in every reachable state:

* Every slot is delivered once and in order in its class. After a flush the
  stream of each class is a prefix of the old stream followed by the new
  stream from index 0.
* No slot is placed into a valid entry.
* No flit is taken as new twice, and every ack covers only flits that the far
  RX took as new.
* No ack, request or ``next_seq`` names a flit that was never sent, and no
  sequence number falls outside the window. Each of these is a protocol error
  in the design and an error in the model.
* No credit count lets the TX send more slots than the far buffer holds.
* The older request in a header is always the one made just before the newest.
* The replay entries are held exactly by the unacknowledged flits, the
  requested and received maps are never set together and are empty outside E
  to the frontier, and the frontier never passes the far TX's ``next_seq``.

Deadlock is checked as the liveness property "every slot delivered and
acknowledged": from every reachable state some sequence of events leads to a
state in which every slot has been sent, every flit is acknowledged and every
class buffer has been read empty. The path may include timer expiries, because
a lost request is only recovered by ``REQUEST_TIMEOUT``. The ``replay`` and
``window`` runs have no retrain and no reset, so there the path never uses
one. "No deadlock" therefore means that the link can always finish its traffic
through its timers alone, without a retrain. rumur also
checks that some rule can always fire.

The model runs once per scenario, with the constants set by the Makefile.

===========  ======================================================
Run          Events
===========  ======================================================
``replay``   Losses and timer expiries, window of 4
``window``   The same with a window of 2, which the three flits fill
``retrain``  As ``window``, with one warm retrain at any time
``reset``    As ``window``, with one reset of either end at any time
===========  ======================================================

Cover properties show that the runs reach the collisions that matter: a
request dropped on a full queue, a request for an acknowledged flit dropped, a
queued request skipped after its ack, a copy of a served request ignored,
both requests of one header new, duplicates both ahead of and behind E, a slot
placed ahead of an empty entry, a class 1 slot readable while the flit at E
(class 0) is missing, a full window, and after a reset slots kept, a slot
beyond a gap dropped and a stream cut.

The model leaves out data from B to A (B sends NOPs only), a third class, the
holding register and the take phase (a slot is given its index as its flit is
sent), several slots per flit, flits arriving in the middle of a request's
pipeline (a request is made as the header is built, so it never names a flit
received after it was made but before the header left), a protocol error that
starts a cold restart (every protocol error is a model error instead), more
than one retrain or reset in a run, the training itself, and the timer values.

Retry RX pipeline model
~~~~~~~~~~~~~~~~~~~~~~~

``model/kor_plink_rx_pipe.m`` fires one rule per clock cycle. It holds the
pipeline's registers: E, the frontier, the received and requested maps at
absolute positions (``seq mod WINDOW``), the request timer age of each
position, ``advance_go``, the placement count, ``candidate_valid`` and
``candidate_seq``, ``carried`` and the validity of the two request registers.
Beside them it keeps a message-level reference RX, which takes each accepted
flit at once: it classifies it, marks it, moves the frontier and moves E past
every received flit in the same step.

The inputs of a cycle are the accepted flit, if any (a NOP or a DATA flit,
with ``seq`` anywhere and ``next_seq`` anywhere up to one past the window), at
least 4 cycles after the last one, whether the flit TX samples the header, and
at most one of a request timer tick, a replay timeout and a warm retrain. A
flush may come in any cycle.

The stages run as the pipeline description gives them:

======  ==========  ============================================  =====================
Stage   Cycle       Reads                                         Writes at cycle end
======  ==========  ============================================  =====================
M       t           E, frontier, received bit of ``seq``          received, requested,
                                                                  frontier
P       t+1 to t+2  nothing                                       placement count
A       t+1         received from E on                            E, received,
                                                                  requested
S       every       E, frontier, received, requested              candidate
R       every       candidate                                     requested, request
                                                                  registers
======  ==========  ============================================  =====================

A search result is kept only from a cycle with no map write, and a request
fires only in a cycle with no map write, so no bypass is modelled and none
exists. The model counts every request timer tick as a map write. The design
counts only a tick that clears a mark, because a tick that clears none changes
only the ages, which the search does not read, and at the smallest
``REQUEST_TIMEOUT`` the tick comes every cycle. The request timer expires a request on the third tick after it was
made, as in the design, but the ticks themselves are inputs, and so is the
replay timeout.

The model checks:

* Stage M gives the reference's verdict (new, duplicate, protocol error) for
  every flit.
* Every request names the oldest missing flit that is not requested, in the
  reference's maps at the time it fires, and fires in a cycle with no other
  map write.
* Whenever no advance is pending, E, the frontier and both maps equal the
  reference's.
* Placement runs only for a flit the reference took as new and ends before the
  next flit.
* The requested and received maps are never set together, both are empty
  outside E to the frontier, and E is never received outside the advance
  cycle.
* A request is replaced as newest only after a header carried it, and dropped
  as older only after a header carried it as older.
* From every state the pipeline can reach one where no missing flit is left
  unrequested (liveness).

To show that the checks can fail, the model was also run with the search
result kept through a map write. It fails in 495 states: a flit is marked
received in the cycle after the search and the request then names it.

The model leaves out the payload and descriptors of placement (two slots a
flit instead of four), request numbers and the sequence numbers of the request
registers, the tick prescaler and the replay counter, and more than one
event of tick, replay timeout and retrain in one cycle.

Results of the package link models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These are the results of ``make -C model plink`` on an 8-thread machine that
was shared with other jobs at the time. Every run passed, and the five runs
took 7 minutes 41 seconds with translation and compilation. Time includes the
liveness check.

===================================  ==========  ========  =======
Run                                  States      Time (s)  Result
===================================  ==========  ========  =======
``kor_plink_replay`` replay           1,473,275        65  passed
``kor_plink_replay`` window             287,470        12  passed
``kor_plink_replay`` retrain            574,940        28  passed
``kor_plink_replay`` reset            1,355,371        72  passed
``kor_plink_rx_pipe``                    62,656        51  passed
===================================  ==========  ========  =======

The replay run took 22 seconds on the same machine when it was idle. With a
window of 4 the retrain run reached 2,946,550 states and the reset run
4,860,513, and they took up to 192 and 174 seconds under load, so both run at
the smaller window to stay well inside the limit.

To show that the message checks can fail, the ``window`` run was also made
with the received bit left out of the "new" test, so that a flit less than a
window ahead of E is always new, as in the plan before review row PL3 of
*Design review* corrected it. It fails in 20,217 states: a second copy of a flit ahead
of E places its slot into the entry that still holds the first copy.

Counterexample and fix
~~~~~~~~~~~~~~~~~~~~~~

The models found one fault in the rules as first written. The TX took a request
as new when ``(number - last) mod 256`` was 1 to 127. That is only right while
the RX is less than half the number space ahead of the TX, and nothing bounds
that lead. The model, run with this rule (``COPY_BY_WINDOW`` set to 1), fails
the invariant "request numbers stay inside the half window" in 757 states.
Scaled to the design the trace is this.

* Stimulus: flit 7 is lost, and flit 0 arrives, so B asks for 7. Every B to A
  flit that carries the request is lost, ``REQUEST_TIMEOUT`` expires, and B
  asks again with the next number. This repeats 128 times before any B to A
  header gets through (in the design it needs about eight warm retrains in a
  row with every reverse flit rejected, because ``RETRAIN_LIMIT`` rejected
  flits start a retrain).
* Expected: the next request that A accepts is served.
* Seen: ``(number - last) mod 256`` is 128 or more, so A ignores it as a copy,
  and it keeps ignoring new requests until the numbers wrap, up to 128 more
  requests at one per ``REQUEST_TIMEOUT``. E stalls, A's window fills, and
  traffic stops for about 128 x 256 cycles.

The fix, which the model keeps, is to compare for equality. Headers arrive in
order and the older request is always the one made just before the newest, so
a copy always carries ``last`` itself. The TX takes the newest request as new
when its number differs from ``last``, and the older one when neither its
number nor the newest's equals ``last``. A new request is then mistaken for a
copy only when the RX is an exact multiple of 256 ahead, and that one request
is recovered by ``REQUEST_TIMEOUT``. The test for this loses one flit from A, then
rejects every B to A flit, through as many warm retrains as it takes, until B
has made more than 128 requests since A last accepted one. It then lets the
reverse direction recover and checks that the missing flit is replayed within
one ``REQUEST_TIMEOUT`` and that every byte arrives once and in order.

Choices
~~~~~~~

Writing the models made us settle these rules.

* A copy of a request is recognized by equality with the last request number
  taken, as above.
* The ``next_seq`` field of a new DATA flit is its own ``seq`` + 1, the next
  new sequence number once the flit is sent. Either value passes the frontier
  check, because the flit's ``seq`` + 1 moves the frontier as well.
* A warm retrain keeps ``req_newest`` and ``req_older`` with the request
  number. Their copies in the first headers after training are new to the TX
  only if it missed them, and serving them costs at most a duplicate.
* After a flush the TX counts no credit until the first header arrives, which
  brings the far buffer's free space.
* A queued request whose flit was acknowledged is skipped only when it reaches
  the head of the queue, so it holds its queue place until then and a request
  arriving meanwhile can still be dropped on a full queue.
* A request timer may expire early, so requests are repeated and flits
  replayed more often than in the design. The duplicates this causes are
  dropped by the received map and never placed.

The minimum register values follow from the pipeline. A request fires only
after two cycles in a row without a map write, and a request timer tick is a
map write, so with ``regs.request_timeout`` below 6 (a tick every cycle or every
second cycle) no request is ever made. A replay timeout below 3 has the same
effect while a flit is missing. These limits come from the pipeline
description and were not model-checked, because the model treats ticks as
inputs.

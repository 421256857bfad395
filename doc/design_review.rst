=============
Design review
=============

The plan of the adapter was reviewed before design work by reviewers who had
no part in it and saw only the requirements and the plan. They worked concrete
cases through it, recomputed its budgets and reported only faults they could
show with a failing case. Rows R1 to R13 come from that review. Rows S1 to S6
come from a second review, which read the plan and the requirements in the same
way and ran nothing. Rows T1 to T4 come from a third review, of the change that
keeps a MAP_REQ coming after its switch flit, again by reading alone. Every fix is part of the *Korea-D2D link adapter specification*.

Each test named below is a cocotb test of the top-level testbench, and the make
command after it runs the group of tests that contains it. ``make -C dv test``
runs every group. Rows S1 to S6 each have a test of their own, grouped in the
runs ``review1`` to ``review6``. Some rows also name a run of the protocol
models described in *Protocol models*.

====  ========  ====================================  ====================================  ========================================================
Id    Severity  Failing case                          Fix                                   Covered by
====  ========  ====================================  ====================================  ========================================================
R1    High      Training sets repeat every 4 words.   A 4-bit set index, the same on all    ``test_bring_up_straight_skewed`` and
                With 2 or more words of skew between  lanes, goes in every training set.    ``test_bring_up_reversed_skewed``
                lanes, deskew can line lanes up one   Alignment matches marker and index,   (``make -C dv bringup``), with skew spread over 0 to
                set apart. Every lane check then      which is unique for any skew under    8 words.
                passes while every CRC-32 fails, and  32 words.
                the link retrains without end.
R2    High      In the 16-lane build the reversal     RX lane NUM_LANES - 1 - p carries TX  ``test_reduced_build`` (``make -C dv spare0``), the
                rule pointed at RX lane 17 - p,       lane p in both builds.                SPARE_EN = 0 build on a reversed and skewed channel.
                which does not exist, so a reversed
                link never trained.
R3    Medium    A replay entry taken when the first   The flit is assembled in a holding    ``test_round_trip_128_cycles``
                slot was picked stayed busy 5 cycles  register, its kind is decided at      (``make -C dv roundtrip``). No NOP in steady state
                past the round trip. At a 128-cycle   hand-off, the RAM is written in the   and utilization at least 95%.
                round trip the link stalled down to   4 cycles after, and an entry is free
                94%.                                  in the cycle its ack takes effect.
R4    Medium    At half width a packer stalled every  The packer runs 4 cycles and stalls   ``test_half_width_random_lengths``
                other cycle delivered beats 1 and 3   4, and the TX remap holds lanes 8 to  (``make -C dv halfrandom``) trains at half width and
                too late, so every half-width flit    15 of the four beats for cycles 4 to  checks every captured flit against the model.
                failed.                               7.                                    ``test_half_width_switch_on_clean_channel``
                                                                                            (``make -C dv halfclean``) switches to half width on
                                                                                            a clean channel and checks that no flit is rejected.
R5    Low       MAP_REQ and its answer shared the     The map acknowledgement has its own   ``test_repairs_in_both_directions``
                one sideband field, so repairs        field in the link record.             (``make -C dv repair``) and
                started in both directions at once                                          ``test_map_request_answered_in_time``
                could starve one of them.                                                   (``make -C dv mapack``), which checks the
                                                                                            acknowledgement within one round trip.
R6    High      With a cell beat as the unit of a     Each cell class is a byte stream. A   ``test_utilization_65_byte_cells``
                slot, 65-byte cells took 2 slots      slot can end one cell and start the   (``make -C dv util65``) and
                each and the link carried 51% of      next, with the end position in its    ``test_utilization_random_cells``
                204.8 Gb/s. Lengths uniform over 64   descriptor. Packers at the ingress,   (``make -C dv utilrand``), both at least 95%.
                to 512 bytes gave 90%.                realigners at the egress, and a
                                                      part-filled slot only when the class
                                                      has nothing more waiting.
R7    High      After a dead lane was replaced, the   At the switch flit the TX rewinds to  ``test_spare_repair_dead_lane``
                TX had already honoured the NAK       its oldest unacknowledged flit and    (``make -C dv repair``). Traffic on the spare within
                epoch and sat on a full replay        the RX opens a new epoch if it        4,000 cycles, every byte once and in order.
                buffer sending NOPs. Traffic came     waits. An accepted flit with the
                back only when a timer fired,         current epoch that is not the
                possibly after 4,000 cycles.          expected one also opens a new epoch.
                                                      REPLAY_TIMEOUT is 256 cycles.
R8    High      RETRAIN_LIMIT rejected flits counted  The rejected-flit count is held at    ``test_spare_repair_dead_lane``
                from the last good flit ran out       zero from the repair decision until   (``make -C dv repair``) with the default
                before the switch flit of a           the switch flit has passed (since     RETRAIN_LIMIT. RETRAINS stays 0 at both ends.
                dead-lane repair, and the retrain     T1, until the acknowledgement or
                cut the repair short.                 flit N + 64 as well), and while a
                                                      width change waits for its
                                                      acknowledgement.
R9    High      A burst across several lanes, or the  Windowed counters are charged only    ``test_burst_over_three_lanes``
                partner's reset, pushed several       in flit mode and only from flits      (``make -C dv errors``), a burst over 3 lanes, and
                lanes over the threshold together.    with exactly one failing lane. Other  ``test_reset_b_while_a_replays`` and
                Both spares were used up for good,    failing flits go to MULTI_ERR.        ``test_reset_a_while_b_replays``
                or the link went down.                                                      (``make -C dv reset``). No lane is added to a failed
                                                                                            mask.
R10   High      A third lane that died made every     No retrain on rejected flits while    ``test_third_lane_waits_for_ack``
                flit fail while the width change      the acknowledgement is pending. The   (``make -C dv halfwidth``). Nothing crosses the dead
                waited for its acknowledgement. The   dead direction waits, and the other   direction and nothing retrains before MGMT_ACK, and
                old rule then retrained both          direction runs on and carries the     the link runs at half width after it.
                directions, where full width could    MAP_REQ once the acknowledgement is
                not train and half width was not yet  written.
                allowed.
R11   Medium    A width-changing MAP_REQ that         A late width-changing request makes   ``test_late_width_change_request``
                reached the TX after the switch flit  the TX start a retrain at once, and   (``make -C dv halfwidth``), which fails every B to A
                left the two ends framing flits of    training applies the requested mask   flit until shortly before the switch flit, so that
                different lengths, which replay       and width.                            the request reaches A late. It checks that the link
                cannot mend.                                                                ends at half width with every byte delivered, but
                                                                                            not that a retrain took place. The ``half_width``
                                                                                            run of the link model (``make model``) reaches a
                                                                                            late width change and checks delivery through it.
R12   High      After a cold restart the survivor     Each receiver restarts its credit     ``test_reset_b_with_stalled_class_at_a``
                advertised its whole buffer depth     counts at the free space of its       (``make -C dv reset``) and
                while undelivered slots still sat     buffers.                              ``test_reset_a_with_stalled_class_at_b``
                behind a stalled client, so the                                             (``make -C dv reset2``). No slot is overwritten or
                partner overran the buffer.                                                 dropped. The ``reset`` run of the link model
                                                                                            (``make model``) checks credit conservation across
                                                                                            the restart.
R13   High      At a cold flush the tail of a cell    The TX ingress discards the rest of   ``test_reset_b_while_a_replays`` and
                whose head had already been           every cell whose head had been taken  ``test_reset_a_while_b_replays``
                acknowledged went to the freshly      into a flit, acknowledged or not.     (``make -C dv reset``). Every delivered cell is a
                reset partner, which delivered it as                                        sent cell or a prefix of one closed with tuser set.
                a whole good cell.                                                          The ``reset`` run of the link model (``make model``)
                                                                                            checks that no cell starts without its head.
S1    High      A replaced lane that stays dead       Lanes already in the RX failed mask   ``test_review_s1_replaced_lane_hides_next``
                fails in every flit. When a second    are left out of the                   (``make -C dv review1``), where the second, marginal
                lane starts to fail, every flit then  exactly-one-failing-lane rule.        lane still reaches its threshold and takes the last
                has two failing lanes, goes to the                                          spare. ``test_reversal_with_both_spares``
                multi-lane count, and the second                                            (``make -C dv repair``) keeps lane 2 dead while lane
                lane is never repaired.                                                     9 is repaired.
S2    Medium    Short cells on one port filled a      Every cell slot is charged 64 bytes   ``test_review_s2_short_cells_take_no_extra_slots``
                slot each but were charged only       in the DRR, whatever its fill.        (``make -C dv review2``). At equal weights, 8-byte
                their bytes, so that port took most                                         cells on port 0 against long cells on port 1 each
                of the link from a port with long                                           get at least 98% of half the slots.
                cells.
S3    High      The partner retrained, for example    A receiver in flit mode that sees     ``test_review_s3_partner_reset_during_ack_wait`` and
                after its reset, while a width        training sets, in any word position,  ``test_review_s3_partner_retrain_during_ack_wait``
                change waited for its                 on at least 4 lanes for 8 cycles in   (``make -C dv review3``). B follows within 400
                acknowledgement. The rejected-flit    a row, one of them the lane of        cycles and the link comes back at half width.
                count was held, so the waiting side   logical lane 2 or 3, starts a warm    ``test_partner_training_seen_in_flit_mode``
                never followed and the link hung.     retrain in every state.               (``make -C dv retrain``) covers the rule without a
                                                                                            pending acknowledgement.
S4    High      The flit being assembled survived a   The flush empties the holding         ``test_review_s4_partial_cell_at_partner_reset``
                cold flush and was sent after         register, and the TX ingress drops    (``make -C dv review4``), and
                training, so the head of one cell     the rest of every cell whose head it  ``test_reset_b_while_a_replays`` and
                was joined to bytes of another.       held.                                 ``test_reset_a_while_b_replays``
                                                                                            (``make -C dv reset``). Every delivered cell matches
                                                                                            a sent cell or is a flagged prefix.
S5    High      A retry or credit protocol error      A retrain caused by a protocol error  ``test_review_s5_bad_ack_trains_cold``
                started a warm retrain, which kept    trains cold, so both sides flush.     (``make -C dv review5``) rewrites one ack out of the
                the bad sequence or credit state, so                                        window with valid CRCs. Each side retrains once or
                the error came back after training                                          twice, flushes, and traffic resumes.
                and repeated forever.
S6    High      With a dead third lane every A to B   The link record is sent twice, on     ``test_review_s6_reverse_runs_during_ack_wait``
                flit was rejected, so B took no acks  lanes 0 and 1 and on lanes 6, 7 and   (``make -C dv review6``) and
                or credits from A. B to A stopped as  8, with its own CRC-16, and is read   ``test_third_lane_waits_for_ack``
                well while the width change waited.   from rejected flits when one copy     (``make -C dv halfwidth``). B to A keeps its rate
                                                      and its lanes pass.                   while A to B waits.
                                                                                            ``test_third_lane_on_record_copy_b``
                                                                                            (``make -C dv halfwidth``) spoils copy B and relies
                                                                                            on copy A.
T1    Medium    Every MAP_REQ of a same-width repair  B repeats its request after flit N    ``test_map_requests_lost_until_switch_flit``
                is lost until after its switch flit.  until the acknowledgement or          ``test_map_requests_lost_for_good_retrain_after_bound``
                B switches alone and the link         training, A applies it late two       (``make -C dv latemap``). Traffic on the spare 340
                warm-retrains after RETRAIN_LIMIT     flits after taking it, and the        cycles after the threshold event, no retrain. A
                rejected flits.                       rejected-flit hold lasts until the    request lost for good retrains once per side after
                                                      acknowledgement or flit N + 64.       the bound.
T2    Medium    With requests repeated past N, B      B repeats only its newest request,    ``test_newer_request_replaces_unanswered_one``
                could repeat request 1 after making   and a newer one replaces it. Its      (``make -C dv newreq``). The first request is wiped
                request 2. A takes id 1 as new,       mask holds the lanes of the old one.  for good, B never repeats it after the second, A
                switches back to the older map, and                                         switches once to the map of both lanes, no retrain.
                the link retrains for nothing.
T3    Low       At a late switch A may send a NOP     None. It costs one more rewind,       ``test_map_requests_lost_until_switch_flit``
                stamped with the honoured epoch on    about one round trip, adds one to     (``make -C dv latemap``) measures the repair time
                the new map. B accepts it, opens a    REPLAYS and NAKS, and loses nothing.  with this included.
                new epoch, and A rewinds again.
T4    Low       A wipe of MAP_REQ that corrupts the   The test rewrites the sideband to     ``test_map_requests_lost_until_switch_flit``
                flit makes A reject it and retrain    NONE with fresh CRCs and check        (``make -C dv latemap``), which fails unless MAP_REQs
                before N, so a test could pass        bytes, and fails if no request was    were wiped and A switches late.
                without reaching the change.          wiped.
====  ========  ====================================  ====================================  ========================================================

The reviewers also worked through these cases and found them sound: the flit
byte arithmetic, both cell ports saturated and one port alone, the credit loop
(about 72 cycles against 128-slot pools), the control latency budget, a single
lost flit and its replay, the memory port counts, and the logic depth of the
CRC trees and lane multiplexers at 400 MHz.

Traffic manager
===============

The plan of the traffic manager was reviewed in the same way before design work, by a
reviewer who had no part in it and saw only the requirements and the plan. Rows TM1 to TM9
come from that review, and every fix is part of the *Korea-D2D traffic manager
specification*. Each test named below is a cocotb test of the traffic manager's testbench,
and the make command after it runs the group that contains it. TM2 is also covered by the
queue manager's own testbench (``make -C dv unit_qmgr``).

====  ========  ====================================  ====================================  ========================================================
Id    Severity  Failing case                          Fix                                   Covered by
====  ========  ====================================  ====================================  ========================================================
TM1   High      Ingress 0 sends lossless priority 6   Pause stays per ingress port and      ``test_pair_stalled_class`` (``make -C dv tm_pair``):
                to both egress ports and egress 1     priority, as in priority flow         kor_tm on adapter A's cell ports, cell class 1 stalled
                stalls. PG (0,6) reaches XOFF, so     control. The isolation rule and its   at B. No lossless cell dropped, only the priorities
                egress 0 also loses priority 6 while  target exclude lossless priorities    sending to that port paused, the other port at full
                egress 1 stalls, against the plan's   that send to the stalled port.        rate. ``test_isolation_stalled_port`` (``make -C dv
                isolation rule.                                                             tm_isolation``) checks the same at the manager's own
                                                                                            ports.
TM2   High      A queue holds one single-unit cell.   Head, tail and count are computed     ``test_tm2_appends_on_start`` (``make -C dv
                The reader starts it in the cycle in  from all events of the cycle, and     tm_review2``) sweeps the arrival of two cells against
                which both ports append to the        the head takes the first appended     the start of a queue's only cell over 27 offsets. The
                queue. The new head comes from a      cell directly when the only cell is   queue manager's checker asserts that no link is written
                link being written, so the appended   started. No link is written into a    into a unit freed in that cycle, ``kor_tm_checker``
                cells are lost and the reader walks   started cell or a freed unit.         tracks every unit's place, and the queue manager's
                into a free unit.                                                           testbench (``make -C dv unit_qmgr``) drives the case
                                                                                            directly.
TM3   High      With egress 1 stalled, twelve         The minimum rule admits a cell only   ``test_tm3_minimum_with_empty_pool`` (``make -C dv
                maximum-length lossy cells enter by   while the shared pool is not          tm_review3``): the pool is used up, the twelve cells
                the minimum rule with the shared      overdrawn, so the overshoot is one    under their minimum are dropped, and the lossless
                pool empty. Lossless cells then find  cell per port, which the reserve      priorities pause and finish with no tready hold and no
                no unit inside their headroom, and    covers.                               exhaustion.
                both ports hold tready low.
TM4   High      A flush during a cell being read      The cell being read belongs to the    ``test_tm4_flush_mid_cell``,
                relinks units already read, so units  reader and is finished. A flush       ``test_tm4_flush_with_appends``,
                are freed twice. Units on the         relinks whole queues only, a cell     ``test_tm4_flush_tready_low`` and
                discard list carry no priority, so a  appended in the relink cycle stays,   ``test_tm4_flush_lossless_paused`` (``make -C dv
                PG can stay paused for good.          and every unit's record names its     tm_review4``): counters back to zero and pause_out
                                                      owner, which the walker charges       released after each flush.
                                                      back.
TM5   Medium    With quanta of one maximum cell and   Quanta are the weight times 64        The ``test_fair_`` tests (``make -C dv tm_fair``): four
                64-byte cells, 10,000 cells are       bytes, and a negative deficit         weight sets with 64-byte and random cells, 10,000 cells
                under two DRR rounds, and a queue     carries over.                         each.
                misses its share by up to 13%.
TM6   Medium    A scheduler decision every cycle      Each record carries the next unit's   ``test_rate_one_port`` (``make -C dv tm_rate``): one
                through a 1,024-way byte-count        last flag and byte count, so the      beat per cycle with back-to-back 64-byte cells. ``make
                lookup, the deficit compare, the      read loop does one lookup per cycle,  synth`` for the clock.
                rotate and the head mux does not      and the scheduler's choice is
                close in 2.5 ns.                      registered.
TM7   Medium    A PG paused with full headroom gets   Frees return headroom first, and XON  ``test_tm7_moving_threshold`` (``make -C dv
                XON when another queue drains and     needs zero headroom use and shared    tm_review7``): no tready hold and no drop. The admission
                the threshold rises. It refills to    use below the threshold less the      unit's testbench (``make -C dv unit_admit``) checks the
                the threshold, and the next pause     hysteresis.                           rule cycle by cycle.
                finds its headroom used.
TM8   Medium    A discard list served by 1 in 16      The discard walker frees from the     ``test_rate_one_port_flush`` (``make -C dv tm_rate``):
                buffer reads lowers the egress rate   records alone, with no buffer read.   one beat per cycle while the walker frees a flush of the
                below 64 bytes per cycle.                                                   other port.
TM9   Low       A reset of the manager alone cuts a   The specification states this         ``test_tm9_reset_alone`` (``make -C dv tm_review9``)
                leaving cell without tlast, and a     outcome, and that the normal reset    checks the stated outcome and every cell after it, and
                cell arriving is taken as new after   is shared with the pipeline and the   ``test_first_cycle_after_reset`` (``make -C dv
                reset.                                adapter's ingress.                    tm_reset``) an access on every port in the first cycle
                                                                                            after reset.
====  ========  ====================================  ====================================  ========================================================

The reviewer also worked through these cases and found them sound: two appends to one
queue in port order, a unit freed and reused a cycle later, bank access counts, two lossy
cells crossing a threshold in one cycle, the length cut, a pipeline that ignores pause,
egress tready low, pause_in and port disable in mid-cell, storage and flop counts, both
egress rate rows, latency (about 11 cycles), 2:1 lossless incast, and the depth of the
reader's chain step and the bank choice.

Code review of the built block
------------------------------

A code review of the built traffic manager found the faults below. TM10 was a fault of the
plan's scheduler rule, and its tests fail on the design as it was. The others were gaps in
what the tests and proofs showed. Each fix is part of the specification, the checkers or the
testbench, and the runs named cover it.

====  ========  ====================================  ====================================  ========================================================
Id    Severity  Failing case                          Fix                                   Covered by
====  ========  ====================================  ====================================  ========================================================
TM10  High      Two DRR queues of one port, weights   A queue that holds a whole cell       ``test_tm10_pause_after_each_cell`` (``make -C dv
                1 and 8, cells of 9,216 bytes, both   keeps its deficit, credit or debt,    tm_review10``): 800 cells, shares 0.8912 and 0.1087,
                backlogged. The weight-1 queue is     while paused. A queue that empties    against 0.5000 and 0.5000 before the fix. The
                paused for 20 cycles as each of its   drops its credit and keeps its debt.  ``test_pause_pulses_`` tests (``make -C dv tm_drrpause``
                cells ends. Its debt is cleared       Port disable and flush clear the      and ``tm_drrpause1`` to ``tm_drrpause4``) and
                while it is paused, it wins the next  port's deficits.                      ``test_just_in_time_short`` and ``_random`` (``make -C
                round at k = 0, and the two share                                           dv tm_drrjit``), 10,000 cells each. The scheduler
                the port 1:1 instead of 1:8.                                                checker's rule assertions in every run, and the formal
                                                                                            tasks ``tm_sched-port0``, ``-port1``, ``-bound0`` and
                                                                                            ``-bound1`` (``make formal``).
TM11  Medium    No test checked the bound from a      ``kor_tm_checker`` follows each       ``pause_within_bound`` in every top-level run, worst 3
                threshold crossing to the rise of     ingress beat to the unit it           cycles. ``test_pause_behind_exhausted_headroom``
                pause_out. Checked, the bound also    completes and asserts the bound in    (``make -C dv tm_exhaustwait``): 58 cycles after the
                failed for a unit held behind a PG    every run. The specification times a  beat, 3 after the wait. It failed against the earlier
                whose headroom is exhausted: it is    held unit from the end of the wait.   rule.
                charged only when the wait ends, 58   The headroom formula is unchanged,
                cycles after its beat.                because a waiting port takes no more
                                                      beats.
TM12  Medium    The lossless target was shown only    The testbench decides each start of   ``test_lossless_incast`` at ``PAUSE_RESPONSE`` 32, 64
                at ``PAUSE_RESPONSE`` 32, and the     the worst-case pipeline from the      and 1 (``make -C dv tm_lossless tm_lossless64
                worst-case pipeline of that test      pins of the current cycle, so it      tm_lossless1``): headroom of exactly H, the long cell
                could not reach its limit below 3.    starts its long cell exactly          started exactly at the limit, no drop, no hold.
                                                      ``PAUSE_RESPONSE`` cycles after each
                                                      rise.
TM13  Medium    The admission unit's interface shows  The admission checker keeps its own   Every top-level run, and ``make -C dv unit_admit``.
                neither the minimum nor the shared    copy of each PG's three parts and
                part of a PG, so a unit charged to    XOFF state from the charges and
                the wrong part shows only through     frees it sees and compares them
                ``SHARED_USED`` and                   every cycle. The admission
                ``HEADROOM_USED``.                    testbench compares each part with
                                                      its reference.
TM14  Medium    The queue manager's lists had no      A proof at 3 unit records, set by a   ``tm_qmgr-prove`` and ``tm_qmgr-cover`` (``make
                proof, so a unit in two places, a     parameter of the queue manager, that  formal``), k-induction at depth 1. The twins in
                count that differs from the linked    every unit is in exactly one place,   ``kor_tm_list_checker`` run in every top-level run at
                cells, or two cells of a queue        that each list's count equals its     full size.
                taken out of order would be found     linked cells, and that two watched
                only if a test reached the case.      cells leave in order, each once.
                                                      Each property also has a concurrent
                                                      twin at full size.
TM15  Low       No bound on the scheduler's deficits  The specification bounds every        ``tm_sched-bound0`` and ``-bound1`` (``make formal``)
                was stated or proven, so an overflow  deficit to 16,511 bytes either way,   and ``deficit_in_range`` in the scheduler checker.
                of the 24-bit deficit was not ruled   and a proof shows it.
                out.
TM16  Low       The traffic manager had no named      97 cover points with ``cp_tm_``       ``make coverage`` fails on a listed point that is
                cover points, so the corner cases     labels in a list of their own (4 of   missing or not hit, and on an excluded point that is
                of its plan were not shown to be      them excluded with the reason), and   hit. The ``tm_cover`` run (``make -C dv tm_cover``)
                reached.                              a run of directed tests for those     reaches the rest.
                                                      that no other run reaches.
====  ========  ====================================  ====================================  ========================================================

Package link
============

The plan of the package link was reviewed in the same way before design work, by a reviewer
who had no part in it and saw the requirements, the plan and the adapter's plan for the units
it reuses. Rows PL1 to PL3 come from that review, and every fix is part of the *Korea-D2D
package link specification*. Each test named below is a cocotb test of the package link's
testbench (two ``kor_plink`` instances and the channel model), and the make command after it
runs the group that contains it.

====  ========  ====================================  ====================================  ========================================================
Id    Severity  Failing case                          Fix                                   Covered by
====  ========  ====================================  ====================================  ========================================================
PL1   High      64-cycle channel, both cell ports     Every header carries the two newest   ``test_request_header_lost``,
                saturated. Flit 100 from A to B is    requests, numbered so that the        ``test_two_reverse_flits_lost``,
                uncorrectable, and the B to A flit    sender serves each number once. A     ``test_replay_lost`` and
                that asks for it is uncorrectable     flit still missing REQUEST_TIMEOUT    ``test_request_at_warm_retrain`` (``make -C dv
                too. Flit 100 stays marked            cycles after its last request is      plink_pl1``): every byte once and in order, no window
                requested, so it is never missing     asked for again. The E timer runs     stall after the request header alone is lost, and the
                again, the timer that ran only while  while any flit between E and the      recovery time of each case printed.
                a flit was missing never starts, A    frontier is missing and clears the
                fills its 128-flit window and sends   requested map, and a warm retrain
                NOPs for good. A lost replay or a     clears it too.
                request in flight at a warm retrain
                does the same.
PL2   High      Weights 7:1, control at 5%, 64-cycle  Cell receive buffers of 512 slots     ``test_fair_7_to_1_loss`` and ``test_fair_1_to_7_loss``
                channel, 1% of flits                  and a control buffer of 128, and      (``make -C dv plink_fairloss``): each cell class within
                uncorrectable. Cell 0 runs at about   the sizing rule (rate times credit    2% of its weight share at a 64-cycle channel with 1% of
                0.83 slots a cycle and needs about    loop plus recovery gap) in the        flits uncorrectable.
                287 slots to cover the credit loop    specification.
                and the gap while a lost flit is
                replayed. With 256 slots it runs out
                of credit for about 31 slots a loss,
                DRR gives them to cell 1, and cell 0
                gets about 79% of the cell slots
                against 87.5%.
PL3   High      E waits on an old gap, and flit F     A flit ahead of E whose received bit  ``test_replayed_twice_behind_gap`` (``make -C dv
                ahead of it is requested twice. F's   is set is a duplicate, and its slots  plink_pl3``), and the assertion ``no_place_received``
                first replay is placed and its cell   are dropped. No slot is placed for a  of ``kor_plink_retry_rx_checker`` in every run. A
                1 slot k is read out. The second      received flit, which is asserted. A   protocol error starts a cold restart in
                copy is still ahead of E, so the      protocol error in the sequence,       ``test_protocol_error_cold_restart`` (``make -C dv
                rule "0 to 127 ahead is new" places   request or placement state starts a   plink_pl3``).
                slot k again behind the reader, and   cold restart, because a warm
                it is delivered a second time after   retrain would keep the faulty state.
                slot k + 511.
====  ========  ====================================  ====================================  ========================================================

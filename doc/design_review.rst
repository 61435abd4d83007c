Tugtupite-LLS design review
===========================

Before design work the architecture was worked through case by case, looking
for operations that meet on the same state, full queues, errors and resets in
mid-operation, and the budgets were recomputed. Each row below is a case in
which the plan as first written failed, with the fix now in the design. Rows 1
to 11 were found on the plan before design work. Rows 12 to 17 are further
cases, and row 16 replaces the fix of row 8. Rows 18 to 30 come from a review
of the one-step correction at 25G and of the launch rule it changed, worked
through from the specification and the design notes alone. Rows 26, 28 and 29
are not fixed in the design yet, and each is also in the README's known
issues.
Rows 31 to 34 come from a review of the retimed egress, in which the editor's
output register takes the place of the crossbar's second register at a line
port, worked through from the specification, the interface specification and
the design notes alone. Row 31 stands as a
written departure, and rows 31 to 34 are in the README's known issues.
Rows 35 and 36 were open faults of the lookup, now fixed, and their fixes have
not had a review of their own.

A row names its covering test once that test exists in the repository, taken
from what the test itself says it checks. Until then it says that the case is
not covered yet. Whether a named test passes is reported by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - #
     - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - 1
     - A 10G PTP Sync over UDP starting in lane 8 is granted on the fast path
       at cycle 9 and its header beat leaves before the UDP port and
       messageType arrive at cycle 13. A parse summary in the header says "not
       PTP" and correctionField leaves unpatched, while holding the header
       pushes /S/ past cycle 16.
     - high
     - The header beat carries only the SOF stamps (80-bit time of day, 48-bit
       free-running time). The egress editor parses every frame itself.
     - top-level case ``ptp_timestamp``
   * - 2
     - A flooded or trapped frame whose map includes the CPU leaves a CPU copy
       at the head of the multicast queue. With the CPU not reading, every
       later multicast frame of that ingress waits and the buffer fills in
       about 5 us.
     - high
     - The CPU copy of every frame goes to the CPU queue under its page limit,
       never into a multicast residual map. A frame may sit on the CPU queue
       and one other queue.
     - unit test ``ibm`` (phase ``cpu_limit``), top-level case ``cpu_path``
   * - 3
     - With one crossbar input per ingress, a stored 1,518-byte copy read at a
       10G egress's pace holds the input for about 397 cycles. A frame from the
       same ingress to an idle egress misses its 16 cycles, and a 25G ingress
       feeding two 10G egresses loses about a quarter of its frames.
     - high
     - Up to four streams per ingress, interleaved word by word with a stream
       number on each beat. Bypass beats go first, and read streams are
       admitted within a rate budget so a started stream never runs below its
       egress line rate.
     - top-level case ``bypass_during_read`` (a frame to an idle egress while
       a stored 9,216-byte copy is read). The load cases of a 25G ingress
       feeding two 10G egresses are not covered yet
   * - 4
     - The multicast fast path required an empty multicast queue, so a copy of
       frame M1 to a busy egress blocked frame M2 to an idle egress for
       hundreds of cycles, though order is kept only per egress.
     - high
     - Per ingress and egress counts of queued copies by class. The fast path
       to an egress needs a zero count for that class.
     - top-level case ``multicast_idle_busy``
   * - 5
     - An unknown unicast DA floods through the multicast queue with its copy
       to a busy egress queued. The DA is then learned on that egress, and the
       next frame to it goes by its unicast queue or the fast path and
       overtakes the flood.
     - medium
     - The class is the DA's. A unicast frame joins the multicast queue behind
       any queued flooded copy to its egress, and a queued flooded copy waits
       for the unicast queue to that egress to empty.
     - top-level cases ``diverted_order`` and ``learn_flood_order`` (the
       address is installed by a table write, not learned)
   * - 6
     - Tables sized at exactly 8,192 and 4,096 places. Two-way cuckoo hashing
       with four-entry buckets fills to about 95 to 98%, so inserts fail near
       3,900 to 4,000 groups.
     - high
     - 1,280 and 640 buckets per way (25% headroom), an index by multiply and
       shift, and an eight-entry stash per table.
     - unit test ``lookup`` (``uc_fill``, ``mc_fill``)
   * - 7
     - Two groups of one VID that share their low 23 bits. A 10G frame to
       either waits for the final decision at cycle 13 and leaves as late as
       cycle 21.
     - medium
     - The early decision uses the union of the maps of every matching entry,
       and the final decision stomps copies outside the final map. The limit
       of eight such groups per VID in the buckets is stated in the interface
       specification.
     - top-level case ``aliased_groups_10g``
   * - 8
     - 10G IGMP reports and link-local frames were forwarded early and then
       stomped, so every 224.0.0.x query or leave flooded stomped copies
       across the VLAN.
     - medium
     - None now. The first fix, taking 01:00:5E:00:00:xx off the early
       decision, delayed market data (row 16) and was removed. At 10G such
       frames forward early again, and copies outside the final map are
       stomped and counted as ``CNT_DECISION_STOMP``.
     - top-level case ``early_group_10g`` (the stomp counter disagrees with
       the model, listed in ``dv/known_issues.txt``)
   * - 9
     - Port soft reset was a shadowed setting taken at a frame boundary. It
       could start mid-transfer, strand credits and hold the source's crossbar
       input, and once in reset the port never reached the boundary that would
       release it.
     - high
     - Enable and soft reset act at once. The port is granted nothing, its
       egress keeps taking and discarding so credits return, the receive side
       ends a frame in progress as bad, and queued copies to it are dropped at
       their queue heads.
     - top-level case ``reset_traffic`` (unicast only)
   * - 10
     - Multicast copies to idle egresses whose strobes are out of phase cannot
       leave in the same cycle.
     - low
     - All fast-path copies launch by one rule, and the interface
       specification requires the strobes of one speed to be phase-aligned.
       Under that rule they leave together.
     - top-level case ``multicast_split``
   * - 11
     - Untagging a 64-byte tagged frame with the trailer off sends a 60-byte
       runt.
     - low
     - The editor pads a shortened frame to 60 bytes before the FCS.
     - top-level case ``untag_pad``
   * - 12
     - A 25G ingress reading a stored frame from its buffer used up the read
       rate budget, and the bypass of the next frame was refused, missing the
       latency bound.
     - high
     - The fast path is never refused for the read budget, and bypass beats go
       first. A frame read from the buffer launches at its egress only once
       224 words or its end are in the egress FIFO, so a read slowed by the
       bypass cannot underrun.
     - top-level case ``bypass_during_read``, unit test ``arbiter``
       (``stream_budget``)
   * - 13
     - A unicast frame could overtake an earlier unicast frame to the same
       egress that had been diverted to the multicast queue.
     - high
     - A unicast frame is diverted to the multicast queue while any
       unicast-class copy for that egress, flooded or diverted, is still in
       that queue.
     - top-level case ``diverted_order``
   * - 14
     - Back-to-back 9,216-byte frames lost every second frame, because a frame
       held all its pages until its last copy left and the next one found no
       room at admission.
     - high
     - A page is freed as soon as it is written and no remaining copy can need
       it.
     - unit test ``ibm`` (phase ``jumbo_bypass_25g``)
   * - 15
     - Frames with a bad FCS could teach, move or refresh table entries.
     - medium
     - Learn, move and refresh requests are held until the frame ends and are
       discarded if it is bad.
     - unit test ``lookup`` (``learning``)
   * - 16
     - The IGMP exception of case 8 took every frame to 01:00:5E:00:00:xx off
       the early decision, which also delayed 239.0.0.x and 224.0.0.107
       market data at 10G past the latency bound.
     - medium
     - Frames to 01:00:5E:00:00:xx take the early decision like any other, and
       an IGMP frame found in the third word stomps the copies already
       launched.
     - top-level case ``early_group_10g``
   * - 17
     - A port leaving soft reset in the middle of a transfer could send the
       tail of a frame as a fragment with a valid FCS.
     - high
     - After a soft reset or disable ends, the egress discards until the next
       header beat, and the port reports busy until copies queued before the
       release are dropped.
     - top-level case ``reset_traffic``
   * - 18
     - A UDP checksum updated with the carry out of the low 48 bits of the
       correction sum is off by one when the high 16 bits are not all ones,
       for example a correctionField of 0x0000_FFFF_FFFF_0000 plus a residence
       of 0x10000.
     - low
     - The checksum takes the wrap past 2\ :sup:`64`, the 48-bit carry with
       the high 16 bits all ones, in both the streamed and the late sum.
     - editor unit test (correction trials near the 48 and 64-bit carries)
   * - 19
     - A look-ahead time taken straight from the time source would lead by
       three cycles, not two, and put every residence one cycle off.
     - low
     - The look-ahead time is taken one register after the source, two cycles
       ahead, and an assertion compares it with the port's time two cycles
       later.
     - top-level case ``ptp_timestamp``; assertion ``a_fr_ahead``
   * - 20
     - At a 25G egress with the correction on, PTP event messages over
       Ethernet start in lane 8 only, so back-to-back 64-byte Syncs get gaps
       of 8 and 24 bytes in turn and leave at about 95.5% of line rate.
     - medium
     - None yet. Starting them in lane 0 needs the sum for the departure
       cycle one cycle earlier. Listed as a known issue.
     - top-level cases ``ptp_sync_rate`` and ``ptp_sync_lane0_25g`` (both
       fail, known issues)
   * - 21
     - With the 25G launch at cycle 14, the old correctionField of a 25G UDP
       message reaches the editor at cycle 16 and the checksum word is a cycle
       late at some strobe phases, so the frame is cut short.
     - high
     - The 25G launch is at cycle 15, which still leaves by cycle 16, and the
       late sum takes two cycles. The margin is zero at some phases, so the
       budget rests on the worst phase being in the tests.
     - top-level case ``ptp_timestamp``
   * - 22
     - The editor holds one frame, so a stored PTP message over UDP at a 25G
       egress can start only once the editor has its correctionField, which
       comes late when frames are short and back to back. Some gaps are then
       longer than the shortest the deficit idle count allows.
     - medium
     - None yet. The launch rule allows the wait, and the loss is listed as
       a known issue.
     - top-level case ``ptp_stored_udp_25g`` (fails, known issue)
   * - 23
     - The interface gave the prefill cap as 224 words with a table to match,
       while the same section said 448, and the design notes kept a paragraph
       on a 256-word FIFO. With a cap of 224, a 9,216-byte copy from 25G to
       25G read beside a bypass saturated by 65-byte frames runs empty after
       about 500 cycles.
     - high
     - Both documents give one rule, capped at 448 words with a 512-word
       egress FIFO, and the RTL uses the same constant.
     - ibm unit test (read copies checked word by word behind a busy
       bypass); top-level case ``buffered_cut_prefill``
   * - 24
     - The fast path needs a free stream. A 10G ingress reading three stored
       1,518-byte copies to 10G egresses and one CPU copy holds all four
       streams, so a frame to an idle 10G egress with no other requester is
       queued and leaves hundreds of cycles late.
     - high
     - Stream 3 of every ingress is kept for the bypass and the reads use
       streams 0 to 2, so a fast-path grant never waits for a read stream or a
       reservation. An ingress now reads at most three copies at once.
     - top-level case ``fastpath_streams_busy`` (fails, known issue)
   * - 25
     - The interface calls an egress idle when nothing is queued, connected or
       in its FIFO when the decision appears, while the design also needs its
       editor and framer empty and no grant in flight. A frame decided while
       the previous frame's tail is still in the framer is queued and leaves
       about 130 cycles after its SOF. The decision cycle at each speed is not
       given at the pins.
     - high
     - The interface gives the decision cycle of each speed from the receive
       valid, and the idle test from the strobe that took the previous /T/.
       The design is unchanged, so such a frame is still read from the
       buffer.
     - top-level case ``idle_egress_edge`` (the new SOF from 24 cycles before
       to 24 after the previous /T/ at both speeds, with the fast path
       required once that /T/ has left)
   * - 26
     - At 10G with a deficit of 7, a frame whose /T/ is in lanes 13 to 15 of
       the word taken at the strobe before the launch strobe leaves a gap
       below the deficit plus 5 if the next bypass copy starts at its launch
       strobe. Either the gap rule or the launch cycle gives way.
     - medium
     - None yet. The launch rule must either count such an egress as busy or
       state the slip.
     - top-level case ``launch_deficit_10g`` (the design queues the copy)
   * - 27
     - A fast-path copy whose bad FCS is known before its /S/ (a 64-byte bad
       frame at 25G has its verdict by cycle 11 and leaves at 15 or 16) reads
       as dropped in the receive rules but is stomped by the design.
     - medium
     - The interface says that a copy granted on the fast path, or whose read
       is granted, always leaves and is stomped if bad, and that a read copy
       may go either way when the pins cannot show its grant. The bypass
       holds the end beat for the verdict, and the reader marks the end beat
       with the frame's bad flag, so the design does so at every phase.
     - top-level cases ``bad_fcs_stomp`` and ``bad_fcs_late_copies``, and
       ``bad_fcs_fast_phases`` at every strobe phase
   * - 28
     - The 25G bypass budget for the UDP checksum and the tagged
       correctionField has no slack at some strobe phases, and the worst phase
       is found by the tests rather than derived.
     - medium
     - None yet beyond the launch at cycle 15 of row 21.
     - top-level cases ``ptp_timestamp`` and ``latency_sweep`` over all 33
       strobe phases
   * - 29
     - A ``COMMIT`` of transmit settings shortly before a copy's /S/ has no
       defined outcome: the hold, the lane and the transmit compensation are
       fixed before /S/, while the interface takes settings at departure.
     - low
     - The interface fixes the boundary at the committed set of four cycles
       before the /S/ strobe. The egress keeps the sets of the last four
       cycles, and the editor takes the one that the strobe selects. The frame
       end and any word with PTP fields wait until that set is known (see
       *Transmit settings* in the design notes). Three exceptions are known
       issues.
     - top-level cases ``tx_commit_stored``, ``tx_commit_boundary`` and
       ``tx_commit_sweep``
   * - 30
     - The requirement that all copies of a multicast frame to idle egresses
       leave in one cycle is narrowed in the interface to egresses of one
       speed without a written reason, and the exceptions of rows 24 to 26 are
       not listed.
     - low
     - The interface gives the reason once, under the fast path: across
       speeds no copy takes the fast path and the strobe patterns have free
       phase. It lists the exceptions, a tail still in the egress (rows 25
       and 26) and a competing request, while row 24 is gone.
     - top-level cases ``multicast_split`` and ``multicast_idle_busy`` (one
       speed), and ``multicast_mixed_speed`` (groups over both speeds with
       the ingress and a busy egress in them)
   * - 31
     - The specification lists two pipeline stages for the crossbar. At the
       32 line outputs the crossbar now has one, and the register counted as
       its second is the editor's output register, which also holds words for
       the editor (the 10G checksum word waits in it until its patched values
       are ready). The one cycle from the crossbar's first register to that
       register holds the group select across the 33 x 33 array, the write
       port and fall-through of the egress FIFO and the first half of the
       editor, and the design notes give no timing for it. The unit table
       still gives the crossbar two register stages, and the proof harness,
       said to hold the crossbar as it is in ``rtl/``, keeps a second
       register at every output.
     - medium
     - Not fixed. The crossbar keeps both registers only at the CPU output,
       and this departs from the specification's two stages. With both
       registers kept at a line output and the editor's register added, the
       40-byte 25G runt of row 32 left as /S/ then /E/, and without the
       editor's register the egress path missed the clock by 670 ps in
       ``make synth``. No cycle has been found on the receive side yet. The
       path through the group select, the FIFO and the editor's first half is
       inside the 32-port ``make synth`` figure (61 ps to spare, worst path
       in the arbiter), with no figure of its own. The unit table now says
       what the crossbar holds. Listed in the README's known issues.
     - ``make synth`` (timing only)
   * - 32
     - A 40-byte runt through the bypass at a 25G port pair, bad by its FCS or
       by a code error (both are marked on the end beat). The latency budget
       records that this frame left as /S/ followed by /E/ when one more
       cycle was added, so at that strobe phase its first data word is now
       loaded in the last cycle before the strobe after /S/ at best. The 25G
       figures of the design notes (header at the editor in cycle 10 or 11,
       /S/ at 15 or 16) would leave that word at least one cycle, so the
       runt's path is later than the budget shows, and neither the word nor
       its cycles are in the budget.
     - medium
     - None yet. The runt's cycles must be derived in the latency budget and
       its worst strobe phase must be in the tests.
     - top-level case ``runt_phases_25g`` at every 25G strobe phase and in
       both lanes, and ``fault_priority``
   * - 33
     - The latency budget says that a word at the receive pins in cycle ``p``
       is taken by the editor in ``p+2`` and loaded in ``p+3``. The 10G
       checksum word is at the pins in cycle 12 or 13, so by that rule it is
       in the editor's output register from 15 or 16, while the budget and
       the 10G example put it there in 19, when the next word arrives. The
       editor cannot load a full word before it has seen the next beat,
       because an empty end beat makes the last four bytes the FCS, as the
       64-byte end word shows. The rule therefore holds only for a word whose
       next beat is in, and the first data words, which leave the holding
       FIFO after the grant, have no cycles in the budget. If the header
       enters the crossbar in cycle 10, the first 10G data word is loaded in
       14 at the earliest, which leaves one cycle against the strobe at 16
       that can follow a /S/ at 12.
     - low
     - None yet. The budget must state the rule with the next beat and list
       the first data words.
     - not covered yet
   * - 34
     - The 25G table gives the correctionField of a message over Ethernet as
       ready by cycle 16. With /S/ at 16 the old field is in by ``t-2``, so
       the pipeline result is used and the patched words leave from ``t+1``,
       cycle 17. For a tagged message the field (bytes 26 to 33) also takes
       the third payload word, and the old value is whole only with the third
       data beat. Both cases still meet their strobes with one cycle to spare
       (ready in 16 and due by 17 with /S/ at 15, ready in 17 and due by 18
       with /S/ at 16).
     - low
     - None yet. The table must give cycle 17 for /S/ at 16 and name both
       words of a tagged message.
     - top-level case ``ptp_timestamp`` checks the values. The table itself
       is not covered
   * - 35
     - The update engine served one learn request at a time, about eight
       cycles each, so with one new source address every 10 cycles about one
       request in six was dropped, and a steady stream of them kept aging
       visits waiting.
     - medium
     - Learns run in a four-stage pipeline with the row write forwarded to
       the learn behind it. Commands, visits and cuckoo walks run between
       learns. Each copy queues four row writes and serves SA lookups ahead
       of them. The lossless rate is one new address every three cycles.
     - unit test ``lookup`` (``learning``, ``aging under learning``). The
       learn rate is not covered yet.
   * - 36
     - The lookup took a frame's port VID, learning bit and speed at its first
       data word and the buffer manager took speed, cut-through and MTU at the
       header beat, while the receive MAC took its settings at /S/. A
       ``COMMIT`` in between gave one frame a mix of old and new settings.
     - medium
     - The receive MAC queues the settings of the cycle before /S/ with each
       header and hands them on with the frame.
     - not covered yet

The budgets recomputed in the same pass held: the 10G /S/ bound (the
first strobe at or after cycle 12 falls by cycle 16), the PTP look-ahead with a
seven-cycle data path, the page counts of 64, 1,518 and 9,216-byte frames, the
crossbar load of uniform random traffic at 90%, the one-cycle timing of the
hash, match, fast-path grant, 16-byte CRC and checksum update, and the table
memory of about 1.1 Mbit a copy before the headroom of row 6.

The launch-rule review also recomputed, and found to hold, the 25G launch at
cycle 15 (the longest run of idle strobe cycles at 25G is one, so /S/ leaves by
cycle 16 at every phase), the 10G checksum word leaving at cycle 24 or later,
the same departure cycle for multicast copies to idle egresses of one speed
outside rows 24 to 26, the prefill values of row 23 against the read rate left
beside a saturated bypass, and the deficit idle count staying within 0 to 7
with an average gap of 12 bytes.

The review of the retimed egress recomputed, and found to hold, the 10G
binding case at every pair of receive and transmit phases (old correctionField
at the editor in cycle 18 or 19, new correctionField and checksum ready in 20
or 21, the checksum word due by cycle 23 to 27, a margin of 2 to 7 cycles),
the end word of a 64-byte frame at 10G (end beat loaded by cycle 25, due by 27
or later, so a bad frame is stomped) and at 25G (loaded by cycle 17 with the
25G figures of the design notes, due by 20 or later),
the 25G UDP checksum (ready and due at ``t+3`` when the strobes fall at ``t``,
``t+1``, ``t+3`` and ``t+4``, so row 28 still has no slack there, while its
tagged correctionField now has one cycle), the room margin of the egress FIFO
(8 words against a round trip of at most six cycles, which the move can only
shorten, because beats now reach the FIFO a cycle earlier) with its 455 and
462-word sums, the common departure cycle of fast-path multicast copies, and the
agreement of the two documents on ``L``, the latency bound, the prefill cap,
the lanes and the wait of a stored copy for its old correctionField. The
documents do not say where the first four words of a stored PTP frame wait
while the framer holds its /S/ back, so that wait was not worked through.

Tugtupite-LLS design review
===========================

Before design work the architecture was worked through case by case, looking
for operations that meet on the same state, full queues, errors and resets in
mid-operation, and the budgets were recomputed. Each row below is a case in
which the plan as first written failed, with the fix now in the design or the
reason for none. Rows 1 to 11 were found on the plan before design work. Rows
12 to 17 are further cases, and row 16 replaces the fix of row 8. Rows 18 to
30 come from a review of the one-step correction at 25G and of the launch rule
it changed, worked through from the specification and the design notes alone.
Rows 26 and 28 were later settled at the pins, each with its case.

Each later review read only the requirements, the interface specification,
the design notes and, for the last three, the README, and was worked through
by someone who had no part in the change.

* Rows 31 to 34 cover the retimed egress, in which the editor's output
  register takes the place of the crossbar's second register at a line port.
  Row 31 stands as a written departure and is in the README's known issues.
  Rows 32 to 34 are mended in the latency budget.
* Rows 35 to 37 were open faults of the lookup and the buffer manager, now
  fixed. The fixes of rows 35 and 36 have had no review of their own, and
  that of row 37 (chained reads) is the subject of rows 38 to 44.
* Rows 38 to 44 cover the chained reads of one queue and the reservation's
  ready flag and reserved multicast set. Rows 38 and 41 did not hold against
  the design, as directed tests showed. Rows 42 and 44 are fixed in the
  documents, row 43 by the handover that rows 49 to 53 cover, and rows 39 and
  40 by the speed-change mechanism of the design notes.
* Rows 45 to 48 cover the lane-0 start of PTP messages over Ethernet at 25G,
  the lane-8 start of stored messages over UDP, the mended latency budget and
  the interface's transmit settings boundary. Row 45 does not hold against
  the design, as cases at every receive phase showed, row 46 is fixed by the
  speed-change mechanism, and row 47 is mended in the design notes.
* Rows 49 to 53 cover the handover of an egress between sources and the early
  return of an ending stream's read rate. Row 49 does not hold against the
  reader, row 50 is fixed in the interface and the design, rows 51 and 52 are
  mended in the documents, and row 53 is mended in the README.

A row names its covering test once that test exists in the repository, taken
from what the test itself says it checks. Until then it says that the case is
not covered yet. Whether a named test passes is reported by ``make test``.

Rows 54 to 63 come from a review of the interface specification for requests
that meet on one address or resource with no stated outcome, and of port stops
in mid-traffic, worked from the specification alone. Rows 54 to 57, 61 and 62
are fixed in the interface, and row 61 in the design as well. Rows 58
and 60 are stated as free order. Row 59 is fixed in the interface and the
design, and row 63 is fixed in the buffer manager. Row 64 was found later by
reading the design's two speed checks of the fast path against the
interface's rule, and is fixed in the design.

Rows 65 to 68 were found by reading the design after the fix of row 39 and
the port-stop rules. Rows 65, 66 and 68 are fixed, and row 67 does not hold
against the design.

Rows 69 to 72 were found by a reading of the design's last changes against
the interface, with directed cases for rows 69 and 70, and by the random
speed and stop case for row 72.

Rows 73 to 84 are faults found at the pins, each fixed and covered by the
cases that the row names. Rows 73 to 83 are faults of the design and row 84 of
the bound checkers, which fired on legal input. Row 75 extends the fix of row
14, and row 79 fixes row 72.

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
     - top-level case ``early_group_10g``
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
     - Fixed. While /S/ has not left, the patch writes the correctionField
       of each cycle into its result register one cycle ahead, for lane 0, or
       for lane 8 once a lane-8 /S/ is loaded, and the editor lets the word
       after a lane-0 /S/ go with the strobe that takes /S/. Such a strobe comes one or two cycles after the
       /S/ word is loaded at 25G, and the register holds the value of
       whichever cycle it is. These messages now start in lane 0 where the gap
       rule gives it, and a burst of 64-byte Syncs leaves exactly as a burst
       of plain frames does. The editor takes the next header together with
       the last word of a frame's tail, so a tagged message whose old
       correctionField ends in its third beat is held in time for a lane-8
       start in the word of the previous /T/.
     - top-level cases ``ptp_sync_lane0_25g``, ``gap_ready_ptp`` (ready gaps held to the shortest, lane 0 included)
       and ``ptp_sync_rate`` (lane of every Sync; the case still fails on the
       loss of its known issue); egress unit test (25G lane-0 messages over
       Ethernet at both strobes after the load, each correctionField against
       the test's own sum); assertion ``a_early_matches_stream``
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
     - Fixed for lane 8. A message over UDP may start in lane 8 in the cycle
       in which its old correctionField is due, and takes the late sum, which
       has the checksum and correctionField ready before the third and fourth
       payload words are due. A lane-0 start, whose third payload word can be
       due at the strobe after /S/, still waits until the old values are
       held. The interface gives both rules.
     - top-level case ``ptp_stored_udp_25g``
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
     - The interface counts such an egress as busy. For a /T/ in lanes 13 to
       15 the strobe after the one that takes it decides whether the egress
       is idle by ``D - 2``, so the copy is read from the buffer and the gap
       rule holds. No copy slips its launch cycle.
     - top-level case ``launch_deficit_10g`` (the /T/ swept over every lane
       and strobe around the launch strobe)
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
     - The interface keeps the 25G launch at cycle 15 and a correct
       correctionField and checksum at every phase. The design notes now
       derive the binding phase: the old UDP field reaches the editor by
       ``t+1`` for /S/ at ``t`` = 15 or 16, so the checksum is ready by
       ``t+3``, and a 25G pattern never has three strobes in a row, so the
       third payload word is due no sooner than ``t+3``. The tagged
       correctionField over Ethernet is ready by ``t+2`` and due no sooner.
     - top-level cases ``ptp_timestamp`` and ``latency_sweep`` over all 33
       strobe phases, and ``ptp_stored_udp_25g``
   * - 29
     - A ``COMMIT`` of transmit settings shortly before a copy's /S/ has no
       defined outcome: the hold, the lane and the transmit compensation are
       fixed before /S/, while the interface takes settings at departure.
     - low
     - The interface fixes the boundary at the committed set of four cycles
       before the /S/ strobe. The egress keeps the sets of the last four
       cycles, and the editor takes the one that the strobe selects. The frame
       end and any word with PTP fields wait until that set is known, at the
       latest in the cycle of the /S/ strobe (see *Transmit settings* in the
       design notes). A runt with one word gone
       ahead lets its end go in the cycle of its /S/ strobe. A runt with none
       is offered to the framer, in every cycle, as its first word for the set
       that a strobe in the next cycle would select, and the framer takes the
       offer only at the strobe that takes /S/. After a speed change the
       editor takes no set early until an /S/ strobe has followed the first
       gap in which the PCS may switch pattern, and frames read from the
       buffer start in lane 8 until then.
     - top-level cases ``tx_commit_stored``, ``tx_commit_boundary``,
       ``tx_commit_sweep``, ``tx_commit_comp``, ``tx_settings_short_runt``,
       ``tx_settings_runt_sweep`` and ``tx_settings_speed_change``, and the
       egress unit test, which toggles PTP correction and lowers the speed
       while stored event messages queue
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
     - The latency budget now lists the runt's cycles, read from simulation
       at every 25G strobe phase and both receive lanes: header at the editor
       in 12 (11 or 13 at some phases) and data words ready to load in 15, 16
       and 17 (a cycle later with the header at 13, seen only with /S/ at
       16). Word 0 has no cycle to spare when /S/ leaves at 15 and the next
       strobe is at 16, or with the header at 13 when the strobes after /S/
       at 16 come at 17, and every other word has one.
       ``fault_priority`` sends two 25G runts, both leaving at 15, one at
       that worst phase and one with strobes in 15 and 17.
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
     - The budget states the rule with the next beat: a data word is loaded
       in ``q+3`` at the earliest, ``q`` being the cycle of the next word at
       the pins, or in ``r+4`` before an end beat whose /T/ is at the pins in
       ``r``. It lists the first data words, which follow the header out of
       the holding FIFO. At 10G the header reaches the editor in 10 and words
       0 and 1 are ready to load in 13 and 15 or 16, against 15 and 19 at the
       earliest, so a /S/ at 12 meets /E/ /T/ in the output register for one
       cycle and word 0 still has two cycles to spare.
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
     - The 25G table gives each case with its source. For an untagged
       message the field is ready in 16 with /S/ at 15 (the pipeline, ``t+1``)
       and with /S/ at 16, where it would have been 17 before the fix of row
       20 and is now the value held a cycle ahead, sent with the strobe. A
       tagged message has a row of its own, with the field in the second and
       third payload words, ready in 17 with /S/ at 15 (the late sum) and in
       16 with /S/ at 16. Read from simulation, its second word is ready in
       the cycle it is due with /S/ at 15, so it has no cycle to spare there,
       not one.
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
   * - 37
     - Back-to-back 64-byte frames at 25G from one ingress to one egress are
       queued from the second frame on, because the egress still holds the
       previous copy when each is decided. The buffer served one copy per
       grant, about 13 cycles a copy against 8.66 at the line rate, so about
       29% of a long burst was dropped at admission.
     - high
     - A read stream that has read its copy takes the next head of the same
       queue without a release or a new round, while the arbiter's chain map
       shows no other request for the egress and the stream has read fewer
       than 64 words since its grant.
     - top-level cases ``ptp_sync_rate`` (plain burst) and ``burst_rate``
   * - 38
     - Ingresses 0 and 1 of the 4-port build, every port at 10G, both hold a
       multicast head with copies to egresses 2 and 3, both egresses busy for
       longer than ``RESERVE_AGE``. Ingress 0 reserves its copy to 2 and ingress 1
       its copy to 3, and both reservations are ready. Egress 2 last served
       ingress 0 and egress 3 last served ingress 1, so egress 2 picks
       ingress 1 and egress 3 picks ingress 0. The rest of a reserved set asks
       with the reserved copy, as the design notes have it, because taking it
       alone would spend the reserved stream. Neither ingress holds the grant
       of its reserved egress, and a reserved set is taken whole or not at
       all, so neither accepts. Pointers move only on accept, so the picks
       never change, and once the grants have stood a cycle the fast path
       cannot take either egress. Both egresses stay idle for as long as no
       other ingress asks for them, and the multicast frames behind the two
       heads fill the buffers and are then dropped at admission. With a
       single such reservation the other egress of the set is still held
       idle by its standing grant until the reserved egress comes round,
       which the ``2N + 8`` cycles per ingress of the bound do not allow for.
       The proved counts (watches while waiting, grants of the egress to
       others) stay at zero in this wait, so they do not exclude it.
     - high
     - Does not hold in the design. The other copies of a reserved set ask
       only while a second read stream is free and the budget covers them on
       top of the reserved rate, and then the accept takes them without the
       reserved copy. Each ingress takes its unreserved copy alone, both
       pointers move, and the reserved copies follow. With one free stream
       only the reserved copies ask, so the grants cannot cross. The design
       notes now say this. The bound checker also fails when an idle, enabled
       egress holds a grant for more than ``N (2N + 8)`` cycles without a
       commit, and it fires on a copy of the accept stage in which a reserved
       set is taken only whole.
     - arbiter unit test ``reserved_sets_crossed_0`` and
       ``reserved_sets_crossed_2`` (assertion ``a_grant_taken_in_time``)
   * - 39
     - A 25G ingress with MTU 9,216 chains copies to egress 5, granted at 10G
       with 4 budget units, beside two read streams to other 10G egresses
       (12 units in all), while 65-byte frames to idle egresses fill the
       bypass. A ``COMMIT`` sets port 5 to 25G, and a 9,216-byte copy is then
       chained. The stream keeps its 10G budget, so the three streams share
       about 0.105 words a cycle each, while the chained copy gets the 25G
       prefill of 441 words, which assumes at most one other stream (0.158).
       Launched at 441 of its 577 words, it drains in about 952 cycles while
       some 100 more arrive, so it runs dry about 36 words before its end.
       No prefill up to the 448 cap would do. At a 10G ingress the same
       ``COMMIT`` gives a stored 9,216-byte copy a prefill of 261 words
       (k = 7, one other stream) while three streams share about 0.243 words
       a cycle, and it runs dry about 84 words early. Without chaining only a
       copy granted before the ``COMMIT`` can meet this, and chaining carries
       it to copies taken hundreds of cycles later.
     - high
     - Fixed. The reader offers no chained copy on a stream whose egresses
       have changed speed since its grant, and takes that speed from the
       grant, so a ``COMMIT`` between the arbiter's and the reader's sample no
       longer splits them. A stream whose egress is raised after its grant
       sends a raised prefill (``k`` = 53/64 or 10/16, for three streams and
       a full bypass) on every beat, and the egress launches on the larger of
       the header's and the newest beat's, or on the largest raised figure or
       the end after its own speed rises (rows 65 and 68).
     - top-level cases ``egress_speed_up_chain`` (``a_chain_same_speed`` fired
       before the chain fix), ``egress_speed_up_read`` (underran before the
       raised prefill) and ``raised_prefill_jumbo``, with ``a_no_underrun``,
       ``a_raised_prefill`` and ``a_stored_start_prefill``
   * - 40
     - A 10G ingress stores a 9,216-byte frame for a 25G egress (10G to 25G is
       stored first, prefill 261 words from k = 7). A ``COMMIT`` then sets the
       ingress to 25G and 65-byte frames to idle egresses fill its bypass
       (68% of the cycles) while the copy is read beside one other stream.
       The prefill follows the speed in the frame's read facts, taken at its
       SOF, while the bypass share follows the port's speed now. The copy gets
       about 0.158 words a cycle, not the 0.363 that k = 7 assumes, and runs
       dry about 165 words before its end. A 1,518-byte frame (prefill 50)
       runs dry about 21 words early. This does not depend on chaining.
     - high
     - Fixed. The prefill takes the ingress side of k from the faster of the
       speed at the frame's SOF and the speed committed when the copy's read
       begins. For a ``COMMIT`` that lands while the copy is already read, the
       port takes no fast path for 4,096 cycles from the SOF of its first
       frame at 25G after one at 10G, so the older copies are read with no
       bypass beside them.
     - top-level cases ``ingress_speed_up_read`` (underran at a 10G egress
       before the first fix) and ``ingress_speed_up_during_read`` (underran
       before the window), with ``a_no_underrun`` and
       ``a_no_fast_after_rise``
   * - 41
     - Ingress 3 chains 64-byte copies to 10G egress 7 when port 7 is put in
       soft reset for 20 cycles. The conditions for a chain do not include
       that both ports run, since the head's own eligibility and the chain map
       leave out the enable map that the request stage applies. Heads queued
       before the restart are then chained and sent into the discarding
       egress without a ``CNT_DROP_DISABLED`` count, and after the restart
       the next chained header ends the discard, so a copy queued long before
       the restart leaves on the wire. The interface drops every such copy at
       its queue head and counts it. A soft reset of ingress 3 during the
       chain does the same to the frames it received before the stop.
     - medium
     - Does not hold in the design. The chain map is open only while both
       ports are enabled and out of soft reset, and shuts two cycles after a
       stop. The buffer manager chains a head only when it would request it,
       and its request already leaves out heads whose egress is stopped,
       whose copy was queued before the egress restarted, or whose ingress
       was stopped since the frame arrived. Such a head is dropped and
       counted instead.
     - arbiter unit test ``chain_port_stop`` (chain map) and top-level case
       ``chain_port_stop`` (egress stop under a chain, 8 ports). The ingress
       stop under a chain is not run in a case of its own.
   * - 42
     - ``X`` is taken as about 660 cycles from a 10G egress's line rate with
       the trailer off. With the append trailer the same 63 words and a
       1,518-byte copy take about 718 cycles on the wire. A stream from a 25G
       ingress to a 10G egress beside two other 10G streams and a full bypass
       reads about 0.105 words a cycle, the rate the prefill table uses, so
       63 words and a 96-word copy take about 1,511 cycles (913 for one
       copy, so the earlier 400 was low as well). With ``X`` = 1,511 the
       formula gives 8,453,632 cycles in the 32-port build and 76,192 in the
       4-port build, against 6,601,856 and 35,344 in the interface
       specification.
     - low
     - ``X`` is now derived in the design notes from the slowest guaranteed
       read rate (1,511 cycles), and the interface specification gives the
       bound as 8,453,632, 277,504 and 76,192 cycles for the 32, 8 and 4-port
       builds. The head-wait cases take the same ``X``.
     - top-level cases ``head_wait_directed``, ``head_wait_round`` and
       ``overload_random``
   * - 43
     - Uniform random unicast of 64-byte frames at 90% load. Each egress
       takes copies from several ingresses, so the chain map stays closed and
       every copy needs its own grant and read. The README measures copies
       from different ingresses about 13 cycles apart at one egress, about
       66% of line rate, so the queues grow until admission drops frames,
       and chaining does not change this case.
     - high
     - The egress is now handed to its next source while the current copy
       ends, and an ending stream's read rate comes back at its notice (see
       *Handover between sources* in the design notes), so copies from
       different ingresses follow each other with no idle cycle.
     - top-level case ``uniform_random_sustained`` (20,000 of 20,000
       delivered)
   * - 44
     - Ingress 2 reserves a copy while all three of its read streams are busy.
       The next cycle the request stage masks the copy's request with the
       reservation in force and drops it, because no stream is free. Read
       as written, "ready from the cycle after the request is first masked
       with the reservation in force" sets ``reserve_ready`` a cycle later,
       hundreds of cycles before a stream frees, while the interface also
       says that the flag means the reservation holds a stream and the budget.
       A checker that counts grants of the egress to others from the earlier
       cycle can count more than ``N`` without a fault in the design.
     - low
     - Both documents now say that the flag rises the cycle after the
       reserved copy's request first passes the mask with the reservation in
       force, as the request stage does.
     - request model of the arbiter unit test
   * - 45
     - A 40-byte runt through the bypass at a 25G port pair, at a receive
       phase and lane that bring its header to the editor in cycle 13 (the
       later case of the budget), with the egress at a phase whose strobes
       fall in 15 and 16. The interface lets the receive valid take any phase
       against the transmit strobes, and the egress is idle, so the header
       falls through the empty FIFO and nothing written ties its cycle to the
       transmit phase. /S/ leaves at 15, and word 0, ready to load in 16 by
       the budget, is due in 15. The output register then holds /E/ /T/ at
       the strobe in 16, and the runt leaves as /S/ followed by /E/ rather
       than whole and stomped, as in row 32. The budget says that the header
       at 13 was seen only with /S/ at 16, which is what runs that tie the
       receive phase to the transmit phase would show.
     - medium
     - Does not hold against the design. Runts of 40 bytes at every one of
       the 33 receive phases, in both lanes and at every transmit phase that
       each receive phase reaches, leave whole and stomped on their launch
       cycle, so a header at 13 comes only with /S/ at 16, as the budget
       says. The design is unchanged.
     - top-level cases ``runt_rx_phases_25g``, ``runt_rx_phases_25g_b``,
       ``runt_rx_phases_25g_c`` and ``runt_rx_phases_25g_d`` (eight receive
       phases each) and ``runt_phases_25g`` (four more, and every kind of
       runt)
   * - 46
     - A 10G ingress with ``V1`` = 4 (so ``D`` = 7) sends a good 64-byte
       frame to idle 10G egress 5, and the copy is granted on the fast path.
       A ``COMMIT`` with write cycle 6 sets port 5 to 25G, so it is in the
       committed set from cycle 8, and the PCS model of port 5 takes the 25G
       pattern in the gap before the copy, as the interface allows. The
       first 25G strobe at or after cycle 12 takes /S/ in 12 or 13, and
       since 8 is at most ``t - 4`` the transmit settings rule gives the copy
       the new speed. Its words still come through the bypass at the 10G
       pace. Word 2 is loaded in 19 or 20 at the earliest (the next word is
       at the pins in 16 or 17), while the third strobe after /S/ falls by
       18 or 19, so the word is due by 17 or 18, and by 15 at the fastest
       phase. The frame leaves cut short with /E/ after word 0 or 1. The same
       ``COMMIT`` during a cut-through read from a 10G ingress to a 10G
       egress (``P`` = 14 words at MTU 1,518) drains the FIFO at 25G while it
       fills at 10G, so a 1,518-byte copy runs dry about 40 cycles after its
       /S/. The interface otherwise stores every 10G to 25G copy first, and
       the README says that the design takes the transmit settings with the
       copy's header (cycle 10 here), so it takes the new speed as well.
     - high
     - Fixed. The transmit model changes pattern no sooner than ``w + 7`` and
       only between frames, so a copy's speed is fixed at its /S/. A
       fast-path copy of a 10G frame whose egress is committed to 25G from
       ``D`` to ``L - 1`` is held at its launch cycle and started like a
       buffered copy once 448 words of it or its end are in the FIFO, and
       counted in ``CNT_SPEED_HOLD``. A buffered copy launches on the prefill
       of the speed it leaves at (row 39).
     - top-level case ``egress_speed_up_fast`` (the ``COMMIT`` at every
       second cycle from 8 before SOF to 22 after, 64 and 1,518-byte
       frames), with ``a_bypass_start_speed`` and ``a_stored_start_full``
   * - 47
     - The transparent clock section gives the late sum's correctionField as
       ready two cycles after the old field reaches the editor. The 25G table
       gives a tagged message over Ethernet, old field whole in 14 and /S/ at
       15, as ready in 17 (``t+2``), three cycles after, which follows from
       the residence of cycle ``t`` being held only in ``t+1``. With strobes
       in 15, 16 and 18 its second payload word is due in 17, so the text
       gives one cycle to spare and the table none. The lane-8 start of a
       stored message over UDP is argued from the text, and it still holds
       with the later figure (correctionField in ``t+2``, checksum in
       ``t+3``, due by ``t+3`` and ``t+5``), but a margin taken from the text
       is a cycle too large whenever the old field comes less than two
       cycles after /S/.
     - low
     - The transparent clock section now gives the correctionField of the
       late sum as ready two cycles after the old field reaches the editor and
       no sooner than two cycles after /S/, as the table does.
     - editor unit test, whose transparent clock trials require the late
       sum's correctionField in ``max(c + 2, t + 2)`` and its checksum in
       ``max(c + 2, t + 3)`` for old values at ``c`` and /S/ at ``t``, and
       top-level case ``ptp_timestamp`` for the values
   * - 48
     - Row 20 gives its fix as a burst of 64-byte Syncs leaving exactly as a
       burst of plain frames does, and names ``ptp_sync_rate`` as still
       failing on the loss of its known issue. The README's results give that
       case as 2,902 of 3,000 Syncs and 2,961 of 3,000 tagged Syncs delivered,
       with mean gaps of 19.43 and 17.43 bytes, against all 3,000 plain frames
       at 12.00 bytes. Its test summary also lists ``gap_ready_ptp``, which
       row 20 names as covering the fix, among the failing cases, while its
       results row gives that case 302 of 302. A burst that left as plain
       frames do would lose nothing, so either the results are older than the
       fix or the fix does not hold, and the documents do not say which. If
       the results stand, 25G permutation traffic of 64-byte Syncs with the
       correction on loses about 3% of its frames, against the
       specification's no-loss target, which turns the trailer off but not
       the correction.
     - medium
     - Not fixed. Both cases must be run on the current design and the
       README and row 20 brought to the one result.
     - top-level cases ``ptp_sync_rate`` and ``gap_ready_ptp``
   * - 49
     - A notified stream can still chain, because the chain map is closed
       only in the cycle of the notice. Ingress 1 reads 64-byte copy A to
       egress 5 and its VOQ to egress 5 holds A2 behind it. Ingress 2's only
       copy F for egress 5 closes the chain map, so A gives its notice in
       cycle 10, and F's held grant is accepted in 11 and pops F in 12. From
       then on no other ingress requests egress 5, so the chain map reopens
       in cycle 14, two stages after the request fell, while A's end beat is
       still due in 15. A has issued its last read and read fewer than 64
       words, so A2 is chained onto A's stream. Ingress 1 can have spent A's
       returned rate on a 25G copy to another egress from cycle 13, so two
       25G streams run at a 25G ingress and the read rates of the prefill
       table no longer hold for either. F and ingress 2's held stream and budget wait behind the whole
       of A2, which may be a cut-through frame of any length still arriving,
       and when A2 ends the stream may give a second notice and return the
       same rate twice.
     - high
     - Does not hold against the design. The reader offers a chain only for
       a stream that has not given its notice (the notice flag is cleared
       only when the stream starts again), so A2 waits for its own grant.
       This was read in the reader, not shown by a case, and the design
       notes now say it in their section on the handover.
     - not covered yet
   * - 50
     - The documents give no outcome for a stop of either port while a grant
       is held. Egress 5 runs at 10G and copy A comes from a 25G ingress
       with two other 10G streams and a full bypass. A gives its notice in
       cycle ``t`` with four beats left, which at its share of about 0.105
       words a cycle take about 38 cycles to cross. The held grant for F,
       a stored frame of ingress 2 queued long before, is accepted in
       ``t + 1``. Port 5 is disabled in ``t + 5`` and enabled again in
       ``t + 20``. A's last beats are discarded, because the egress discards
       until the next frame begins. A's release in about ``t + 38`` loads
       the next connection and raises the go, so F's header is a new frame
       and F leaves whole after the restart. The interface says that a copy
       queued before the restart is dropped at its queue head, or, when its
       transfer was already granted at the stop, discarded at the egress,
       and ``PORT_STATUS.busy`` has already read 0 because a granted
       transfer does not hold it. A soft reset of ingress 2 between the held
       grant and the go has no stated outcome either.
     - medium
     - The interface gives every copy of a stopped egress one outcome and one
       count, and counts a held grant, a chained copy and the egress FIFO as
       transfers granted before the stop, which the egress discards also
       after the restart and counts in ``CNT_DROP_STOPPED`` of the port. The
       arbiter marks a connection in place while its egress is stopped,
       keeps the mark through the handover until the egress is idle, and
       takes no next grant or chained copy for a marked egress, so F is
       discarded and nothing granted after the restart waits behind it. A
       frame cut by the stop counts as stomped. A soft reset of ingress 2
       leaves F granted, so F is sent, stomped if its frame was still
       arriving, as the interface now states.
     - top-level cases ``stop_egress_phases`` (ten stops and soft resets of
       a 10G egress during handovers, chained reads and a full FIFO, every
       copy counted), ``chain_port_stop`` and ``reset_queued_copies``
   * - 51
     - The interface gives ``X`` as 1,511 cycles and the 32-port bound as
       8,453,632 cycles, but a held grant waits for the copy ahead before
       its own first beat. With the copy ahead at the slowest guaranteed
       share (25G ingress to 10G egress, about 0.105 words a cycle) and four
       beats left, the wait is about 38 cycles, and the held stream then
       still has its 63 + 96 words to send at the same share, so ``X`` is
       about 1,550 cycles. The bound becomes about 8,538,000 cycles in the
       32-port build, 283,700 in the 8-port build and 78,100 in the 4-port
       build. The design notes say that the formula was not worked out
       again, but the interface states the old figures as the bound.
     - low
     - Fixed in the documents. ``X`` now includes the held grant's wait of
       four words at the slowest share, 163 words at 0.105 words a cycle or
       1,549 cycles, and the bound is 8,536,320, 283,584 and 78,016 cycles in
       the 32, 8 and 4-port builds.
     - top-level cases ``head_wait_round`` and ``head_wait_directed`` against
       the new figure (the bound checker asserts the counts of rounds and
       grants, not the cycles)
   * - 52
     - The two sections disagree on when a stream releases. The chained
       reads section says that a stream releases when its last word is read,
       and the handover section says that the release comes with the end
       beat as it enters the crossbar. Up to four words can sit in the
       prefetch FIFO after the last read while they wait for room at a full
       10G egress FIFO, about four cycles a word. If the arbiter loaded the
       next connection on the last read, the crossbar would take only the
       next stream's beats from then on and the current copy would lose its
       end. The example (last read by cycle 13, release in 15) follows the
       handover section.
     - low
     - Fixed in the documents. Both sections and the interface give the
       release in the cycle the end beat enters the crossbar, and ``X`` is
       argued for that cycle: the words still in the prefetch FIFO leave at
       the same share as the reads, and the wire sets the pace only when the
       stream is faster than its egress.
     - top-level cases ``head_wait_round`` and ``head_wait_directed`` (the
       bound in cycles), not the release cycle itself, which is internal
   * - 53
     - The README's results give ``uniform_random_sustained`` as 20,000 of
       20,000 frames delivered, while its known issues still list the same
       case at 76.3% with the 13-cycle spacing between sources that the
       handover removes. Its results row also says that the figure comes
       from the case run alone and not from the CI run, so which result
       ``make test`` gives is not stated.
     - low
     - The README gives the result of the CI run and the known issue is
       gone.
     - top-level case ``uniform_random_sustained``
   * - 54
     - Egress 7 runs at 10G and is fed 64-byte copies by one 25G ingress,
       whose stream chains each head as it becomes eligible, so the egress
       FIFO holds several copies when the egress is soft-reset. The copies
       in the FIFO, and the one granted but not yet read, are discarded at
       the egress, while only copies still in a queue count as
       ``CNT_DROP_DISABLED``. The loss table gave that counter for both, the
       port-stop section for the second alone, so the counters could not
       account for every copy that did not leave.
     - medium
     - Every copy for a stopped egress has one outcome and one counter in
       *Port enable and soft reset*: left whole, cut short and stomped,
       discarded at the egress and counted there, or dropped at its queue
       head and counted at its ingress. A testbench checks the sum, since
       the split between the last two is not seen at the pins. The design
       meets it with a discard counter of the egress's own and the stomped
       count of a frame cut short. Without them, copies discarded at the
       egress were counted nowhere and cut frames were not counted as sent.
     - top-level cases ``stop_handover``, ``stop_chain`` and
       ``stop_fifo_full``, which check that every copy is seen on the wire or
       counted once, at every phase of a handover, a chained read and a full
       egress FIFO (8 ports)
   * - 55
     - Ingress 0 reads a 1,518-byte copy to 10G egress 6, whose FIFO is
       full, and is disabled while the read runs. The documents said that a
       stopped port is granted no new transfer and that its queued copies are
       dropped, but not what becomes of a copy already being read, or held as
       the next copy of a busy egress, so neither whole delivery nor a cut
       could be checked.
     - medium
     - A copy whose read was granted before its ingress stopped is sent as
       granted, whole when its frame had ended good and stomped when the
       frame was still arriving.
     - top-level cases ``stop_handover`` (current and next source stopped),
       ``stop_chain`` and ``stop_fifo_full`` (ingress stopped)
   * - 56
     - Software writes ``TBL_CMD`` and reads ``TBL_STATUS`` in the next
       access. The interface said that the status is busy until the change is
       in every copy, but not from which cycle, so a read that still showed
       the done and status of the command before would pass for the new
       command's result.
     - low
     - The commands section now says that a read issued after the write
       response shows the new command as busy or done with its own status.
     - top-level case ``table_status_edge``
   * - 57
     - An insert is busy and software writes ``TBL_INDEX`` before it ends.
       The command writes its result back into the same register, and no
       outcome was given for the two writes.
     - low
     - The argument registers take the software write at once, and the
       registers that the command writes back hold its result once it is
       done.
     - top-level case ``table_status_edge``
   * - 58
     - A 1PPS edge arrives between the reads of ``TB_PPS_SEC_LO`` and
       ``TB_PPS_NS``. Each register is read on its own and a later edge
       overwrites the capture, so the seconds of one capture can be read with
       the nanoseconds of the next, and nothing said so.
     - low
     - Stated as free order in *Requests that meet*, with the reads made
       within a second of the edge that set capture valid seeing one capture.
     - top-level case ``pps_capture_reads`` (each read against the model's
       capture of its own cycle, with edges 29 cycles apart across a seconds
       change)
   * - 59
     - The CPU keeps ``tready`` high, and ingress 0 sends 1,518-byte copies to
       three 10G egresses at 85% of its line rate with a copy for the CPU
       every third frame. The interface gives copies to the CPU egress no
       service bound at all, only that a CPU that holds ``tready`` low can
       hold them, so a copy for a CPU that reads at full rate may wait behind
       its ingress's other copies for as long as they keep its streams busy.
     - medium
     - Fixed. A CPU copy that has waited ``A`` cycles claims the CPU egress,
       one ingress at a time in turn. While the claim stands no other ingress
       asks for the CPU egress, and while the frame fits the FIFO its ingress
       keeps a read stream and 10G of budget for it. A CPU stream is charged
       10G and takes its turn at the crossbar input. The interface states the
       bound for a CPU that holds ``tready`` high (39,746 cycles in the
       8-port build).
     - top-level case ``cpu_service_bound`` (worst wait against the stated
       bound), arbiter unit test ``cpu_claim``, proof task ``round_cpu``
   * - 60
     - A 10G frame to an unknown unicast DA floods, and software clears
       ``uc_miss_flood`` in the cycles between its early decision (cycle 7 to
       9) and its final one. The settings section says only that a global
       setting applies to frames whose decision comes after the write, and a
       10G frame has two decisions, so whether its launched copies leave
       whole or stomped was not given.
     - low
     - Stated as free order in *Requests that meet*, with the outcome of any
       other difference between the two decisions.
     - top-level case ``forward_ctrl_decisions`` (the write at 30 cycles
       around the decisions, each frame left by one pairing and the stomps
       seen equal to ``CNT_DECISION_STOMP``)
   * - 61
     - ``DEVICE_ID`` is rewritten while a 1,518-byte copy waits at a busy 10G
       egress with the trailer on. The settings section says only that a
       global setting applies to frames whose decision, admission or
       departure comes after the write, without saying which of the three
       counts for the trailer or in which cycle, so the device byte of a
       copy that waited across the write could not be predicted.
     - low
     - A trailer takes ``DEVICE_ID`` with the transmit settings, from cycle
       ``t - 4`` of the copy's /S/ strobe. The value rides in the egress's
       history of transmit sets and is written into the trailer when the
       editor edits the frame's end.
     - top-level case ``device_id_departure`` (stored and fast-path copies,
       a write every 37 cycles or so)
   * - 62
     - Port 1 is soft-reset and restarted by a write whose response comes in
       cycle 27,511, the restart cycle ``r`` of *Port enable and soft reset*,
       from which the port was to run in the next cycle. A 128-byte frame
       whose /S/ reaches port 1 in cycle 27,511 itself is received, counted
       and sent.
     - low
     - The rule was a cycle off. The port runs again from ``r`` itself, so a
       frame whose /S/ is in ``r`` is received.
     - top-level case ``stop_handover``, whose first probe after each restart
       reaches the port in ``r`` or ``r + 1``
   * - 63
     - Ingress 3 at 25G feeds 10G egress 7 with back-to-back 64-byte frames,
       read as one chained stream, and is disabled 50 cycles into the burst
       for 16 cycles. The arbiter's checker finds a stream of ingress 3
       released while busy (``a_release_of_busy_stream``) about 15 cycles
       after the stop, and the run ends there, on the current RTL and on
       the RTL with the port-stop counters alike. The egress stopped at 28
       to 33 phases of the same burst, and the ingress at 4 or 5 earlier
       ones, gave no such failure.
     - high
     - Fixed. A grant whose head was dropped at the stop started an empty
       stream, which was released in the cycle after the grant, while the
       arbiter's request register could still hold the dropped head. An
       empty stream is now released no sooner than two cycles after its
       grant.
     - top-level case ``stop_chain``
   * - 64
     - A 10G frame from port 0 goes to port 2 at 25G, with ``D = 7``. A
       ``COMMIT`` in write cycle -2 raises port 0 to 25G, a shadow write
       lowers port 2 to 10G, and a ``COMMIT`` in write cycle 4 puts it in the
       committed set from cycle 6. The buffer manager compares the egress
       speed of ``D - 1`` with the frame's and the arbiter the two ports'
       speeds of ``D - 2`` with each other, so both pass and the copy is
       granted on the fast path. The interface reads it from the buffer,
       because port 0 was not at the frame's speed in ``D - 2``.
     - low
     - Fixed. The buffer manager also asks that its own port's committed
       speed of ``D - 2`` is the frame's, so the checks together give the
       interface's rule.
     - top-level case ``fast_path_speed_commit`` (the three writes swept
       around the frame, and every copy read from the buffer held to its
       prefill and, below the prefill, to its end). On the RTL before the
       fix, a run of the case with a wider sweep (offsets -5 to 4) put two
       trials in the window, which left 16 cycles after their /S/ and
       failed those checks. Buffer manager unit test (no fast request while
       the port's speed of the cycle before differs from the frame's)
   * - 65
     - Ingress 0 at 25G stores a 9,216-byte frame (MTU 9,216) for 10G egress
       1, whose copy is granted at 10G. Egress 1 is committed to 25G soon
       after, and two 2,000-byte copies to 10G egresses 2 and 3 start as the
       copy's prefill comes in, while 65-byte frames to idle egresses fill
       the bypass. The raised prefill with ``k`` = 14 is 513 words, so the
       copy is launched at the 448-word cap. It drains 577 words in about
       952 cycles at 25G while about 100 more arrive at 0.105 words a cycle,
       so it runs dry some 30 words before its end. Found by reading the
       design, and the case was not run on the RTL before the fix.
     - high
     - Fixed. The raised row of a 25G ingress counts in sixty-fourths
       (``k`` = 53) with a cap of 488 words, so the copy waits for 486 words
       at MTU 9,216, which the 512-word egress FIFO reaches. After a rise of
       its speed the egress asks for 488 words or the end (row 68). No copy
       is dropped for a raise.
     - top-level case ``raised_prefill_jumbo`` (five rounds that move the
       start of the other two copies in 50-cycle steps across the copy's
       launch, with ``a_no_underrun`` and ``a_stored_start_raised``, and a
       check that the copy leaves whole at 25G with both other copies
       leaving during its time on the wire in at least three rounds)
   * - 66
     - The CPU port is disabled or soft-reset while a stored copy from
       ingress 0 is on its way into the CPU egress. The copy is dropped and
       none of the counters of its ingress or of the CPU port changes, so a
       testbench cannot account for every copy to the CPU.
     - low
     - Fixed. The CPU egress counts such a copy in ``CNT_DROP_STOPPED`` of
       the CPU port, once, whether its header came while the port was
       stopped or the stop cut it. Copies still queued count in
       ``CNT_DROP_DISABLED`` of their ingress as for an Ethernet port.
     - top-level case ``cpu_stop_drops`` (every copy to the CPU delivered or
       counted once) and the CPU port unit test
   * - 67
     - A 10G stream keeps its 4 budget units when its egress is raised to
       25G, so the ingress may run a stream that is really at 25G beside two
       more at 10G, 18 units by rate.
     - medium
     - Does not hold against the design. The reader takes the stream's
       prefill again on the raise (row 39), and the ingress side is taken
       again at each read and by the fast-path pause after an ingress rise
       (row 40). The arbiter keeps the budget, because the prefill rule counts
       the streams that share the crossbar input round-robin, and the budget
       still bounds their number. A 25G stream is granted beside the raised
       one only when no third stream runs, the 10G streams keep their third
       of the cycles, and the raised stream has its raised prefill. The
       design notes give the argument.
     - top-level cases ``raised_prefill_jumbo``, which runs the raised stream
       beside two 10G streams, and ``speed_sweep_egress``, with
       ``a_no_underrun`` on every egress and ``a_raised_prefill``
   * - 68
     - A 9,216-byte copy from a 25G ingress waits at 10G egress 1 for its
       prefill of 369 words beside two other streams and a full bypass, and
       has 368 words in. Egress 1 is raised to 25G, and the beat already on
       its way brings it to 369 within the 16 guard cycles. The stream,
       which gets about one cycle in ten, sends its next beat, the first
       with the raised figure of 486, after the guard has ended, so the copy
       is launched on the old figure and runs dry.
     - high
     - Fixed. After a rise the egress asks for 488 words or the end for 16
       cycles and then until a beat is written, which the reader sent after
       it saw the rise.
     - ``a_stored_start_raised`` in every top-level case. Found by reading
       the design, and no case is built to hit the window.
   * - 69
     - A 600-byte 10G frame goes on the fast path to idle 10G egress 1. A
       ``COMMIT`` raises egress 1 to 25G between the decision and the launch
       cycle, so the copy is to be held, and the egress is stopped from the
       frame's SOF + 10, before ``L - 1``. The copy is discarded and counted
       in ``CNT_DROP_STOPPED``, but not in ``CNT_SPEED_HOLD``, while the
       counter's text could be read as counting every copy the rise would
       have held.
     - low
     - Fixed in the interface. The hold is taken in ``L - 1``, a copy whose
       egress stops before that cycle counts only in ``CNT_DROP_STOPPED``,
       and for a stop in ``L - 1`` or ``L`` the order is free.
     - top-level case ``stop_speed_hold``
   * - 70
     - A 10G ingress sends bad frames (bad FCS, code error, runt) to idle
       10G egress 1, whose rise to 25G is committed before the frame's
       decision, so the copy goes to the buffer and is stored. The
       reference model still required the copy to leave.
     - low
     - The design was right and the model was fixed: a stored copy of a bad
       frame is dropped, as the interface states for every bad frame.
     - top-level case ``hold_bad_frames``
   * - 71
     - The interface's counter section said that the CPU port's counter 24
       stays at zero, while its table and the port stop section count the
       copies that arrive at a stopped CPU port there.
     - low
     - Fixed in the interface. Counter 24 of the CPU port counts them.
     - top-level case ``cpu_stop_drops``
   * - 72
     - In ``chaos_speed_stop`` seeds 2 and 4, a unicast copy takes the fast
       path to an egress for which a multicast copy of the same ingress,
       decided earlier, is still queued, while the interface's idle rule
       counts every copy decided before ``D`` and not yet gone.
     - low
     - Fixed later (row 79). Order per class held and every frame was
       whole, so only the path and the departure cycle differed from the
       rule.
     - top-level case ``fastpath_queued_other_class``, and
       ``chaos_speed_stop`` on seeds 2 and 4 (``make test`` runs seed 1)
   * - 73
     - A 31-byte runt at a 25G ingress with /S/ in cycle 0 ends in cycle 3
       and is decided in cycle 7 or 8, while the next frame's /S/ can come
       in cycle 5. The writer started a new frame context at every header
       and took the next lookup result as the new frame's, so the frame
       behind the runt was forwarded on the runt's map, while *Forwarding*
       gives every received frame one decision of its own. A runt decided
       just before the next header takes the fast path, and its stomped copy
       held the ingress's bypass stream at the next frame's decision, so that
       frame, to another idle egress, was read from the buffer and left about
       13 cycles after its launch cycle, against *Fast path*.
     - high
     - Fixed. The writer closes a frame that has not had its final result at
       the next header and keeps a record of it, so every result up to that
       final one is the closed frame's and settles only the copies that a
       10G early result launched. A closed frame is bad, so it takes no fast
       path and queues nothing. A decided end beat frees the bypass stream
       in the cycle it leaves, so a frame decided in that cycle takes the
       fast path. The results still carry no tag, which the known issues
       list.
     - top-level cases ``runt_next_decision`` and ``runt_late_decision``
       (runts of 31 to 51 bytes and frames cut by a code error, each with a
       good frame right behind it), ``runt_late_decision_idle`` (every
       egress idle) and ``start_inside_runt`` (frames cut by a /S/ after 32
       to 48 bytes)
   * - 74
     - A frame of exactly its MTU with ``L + 16`` a multiple of 256 (MTU 240
       or 1,520) starts in lane 8 and has its /T/ in lane 0, so it ends with
       an empty end beat. The writer stored that beat as a word, which needs
       a page more than the ceil((L + 16) / 256) that admission reserves,
       and with only the reserved pages free the buffer cut the frame as
       bad. *Loss* says that a frame once admitted is never cut short by the
       buffer, whichever lane its /S/ and /T/ are in.
     - medium
     - Fixed. The writer stores no word for an empty end beat and marks the
       word before it as the end. A read stream that has already sent that
       word sends the empty end beat itself, without a RAM read, and the CPU
       queue counts pages from the same frame state.
     - top-level case ``mtu_frame_last_pages`` (MTU 240 and 1,520, the frame
       in either lane, judged by the counters), ibm unit test (phases
       ``exact_mtu_240``, ``exact_mtu_1520``, ``exact_mtu_9200``,
       ``empty_end_25g``, ``empty_end_10g`` and ``cpu_limit_empty_end``)
   * - 75
     - Every port runs at 25G cut-through with MTU 9,216, which reserves 37
       of an ingress's 64 pages at each SOF, and one ingress sends 9,216-byte
       frames back to back to one idle egress. The first takes the fast path
       and the others are read from the buffer close behind the writer. The
       fix of row 14 freed pages behind the writer only while no copy of the
       frame was queued, and a queued frame gave its pages back only when its
       last reference went. Each frame still held all 37 pages at the next
       SOF, so every second frame was refused at admission, although *Loss*
       frees a page once it is written and no copy still needs it.
     - high
     - Fixed. A copy that leaves its queue while its frame has no other
       reference than the writer is read by its stream alone, and the stream
       returns each page but the frame's first and last once it has started
       to read the next page. A frame read by two streams at once still keeps
       its pages until the later one ends, which the known issues list.
     - top-level case ``jumbo_back_to_back`` (six frames, every one whole and
       ``CNT_DROP_ADMISSION`` at zero), ibm unit test (phases
       ``jumbo_stored_unicast`` and ``jumbo_stored_multicast``)
   * - 76
     - Ports 0, 2 and 3 send PTP event messages over Ethernet to port 1,
       where copies queue, while a ``COMMIT`` toggles its PTP correction
       every 40 to 120 cycles. A copy starting in lane 0 at 25G whose two
       possible transmit sets differ held the word with its correctionField
       in the output register until the set was known. In the cycle of the
       /S/ strobe that came only from the early flags, which are clear when
       the sets differ or the strobe pattern is unsure after a speed change,
       so the framer found no word at the next strobe and cut the copy short.
       *Settings* gives the copy the set of ``t - 4`` however close the
       ``COMMIT``, and *Launch rule and latency* says that a buffered copy
       never underruns its egress.
     - medium
     - Fixed. The strobe that takes /S/ settles the copy's set in its own
       cycle, and the word goes with that strobe. Before /S/ the word takes
       its fields from the lead set, a register, instead of the early flags
       (*Transmit settings* in the design notes).
     - top-level case ``ptp_commit_queued`` (correction toggled and, in the
       second half, the speed moved between 25G and 10G, every copy whole,
       loss judged by the counters), egress unit test (correction toggled
       and the speed lowered while stored messages queue, with the lane-0
       starts that meet the boundary counted)
   * - 77
     - The CPU port's ``PORT_MTU`` is 64 and the CPU injects 2,000-byte
       frames to two 10G and two 25G egresses. *Inject stream* allows 60 to
       9,212 bytes whatever that MTU, but the buffer manager worked out the
       prefill of CPU frames from ``PORT_MTU``, which bounds nothing for an
       injected frame. The copies were launched after at most five words,
       and those to the 25G egresses, read beside the 10G streams, ran dry,
       while a buffered copy must never underrun its egress.
     - medium
     - Fixed. The prefill of every CPU frame takes MTU 9,216, the longest
       inject and its FCS, as *Launch rule and latency* now states. The
       interface also states that an inject too long for a buffer is
       dropped at its header and counted in ``INJECT_DROPS``.
     - top-level cases ``inject_beyond_cpu_mtu`` (1,600 to 2,000 bytes with
       ``PORT_MTU`` at 64), ``inject_over_cpu_mtu`` (1,900-byte injects to
       four ports, and a 4,000-byte one that the 8-page buffer cannot hold,
       dropped and counted once) and ``inject_jumbo_reset_mtu`` (9,212 bytes
       to eight ports at both speeds with ``PORT_MTU`` at its reset value)
   * - 78
     - A 25G frame stops after 56 to 120 bytes with the /S/ of a good
       100-byte frame, in lane 0 or lane 8, with no /T/ between. The receive
       MAC ended the first frame with a code error and started nothing, so
       the good frame was lost, while *Receive* says that a /S/ inside a
       frame ends that frame with a code error and starts a new one.
     - low
     - Fixed. A lane-8 /S/ starts a frame whatever lanes 0 to 7 hold, and a
       lane-0 /S/ inside a frame starts one when lanes 8 to 15 hold no end. A
       lane-0 start shares its word's CRC operation with the cut frame's end,
       and the FCS check restarts its CRC from the upper half of that word.
       The new frame can be decided up to about two cycles late, which the
       interface allows and the known issues list as not measured against
       the fast path.
     - top-level cases ``start_inside_frame`` (the /S/ in either lane) and
       ``start_inside_runt``, rx_mac unit test (frames cut by the next /S/ in
       both lanes after any number of words, and a frame of no byte nested
       between)
   * - 79
     - The writer asked for the fast path to an egress when no copy of the
       frame's own class from its ingress was queued for it. A unicast frame
       ignored multicast copies in the multicast queue, and a multicast frame
       ignored the VOQs and the unicast-class copies of the multicast queue,
       while the idle rule of *Fast path* counts every copy decided before
       ``D`` and not yet gone (row 72).
     - low
     - Fixed. A fast request needs zero queued copies from the ingress to
       the egress of either class, so the writer ORs the VOQ map with both
       maps of the multicast queue. Order alone would need only the frame's
       own class (*Queues* in the design notes).
     - top-level cases ``fastpath_queued_other_class`` and
       ``fastpath_queued_unicast_first`` (the unicast copy waiting in its
       VOQ or behind a flood in the multicast queue), ibm unit test, which
       checks every fast request against the copies it knows to be queued
   * - 80
     - Software writes every argument register while a table command runs.
       A command that returned an entry loaded every argument register from
       the response (VID, key, port, member and untag maps), whichever table
       the entry came from, and ``TBL_INDEX`` was loaded after any command
       that ended ``TBL_OK``. A write made while the command ran was lost in
       registers that it does not return, such as ``TBL_PORT`` after a
       multicast lookup, while *Commands* in the interface has an argument
       register take a software write at once and only the registers that
       the command writes back take its result.
     - low
     - Fixed. A command loads only the registers of its kind and status
       (``TBL_INDEX`` after an insert, ``TBL_INDEX`` and the entry after a
       lookup, the entry after a read by index, the maps after a VLAN read),
       and every other argument register keeps taking software writes, also
       in the completion cycle. The interface now lists them.
     - top-level case ``table_writeback_busy`` (each kind of command, with
       the write-backs that the interface leaves open accepted either way or
       not judged), ctrl unit test (every operation, table and argument
       register, written before, in and after the completion cycle)
   * - 81
     - A port is disabled or soft-reset before the decision of a frame whose
       VLAN leaves the port out. The writer counted ``CNT_DROP_VLAN`` beside
       ``CNT_DROP_CODE`` for the cut frame, and decided a frame cut before
       its tag in the port's own VLAN, while *Port enable and soft reset*
       counts such a frame once, as a code error. The first fix marked every
       frame that saw the stop before its decision, so a frame that had ended
       before the stop lost its VLAN drop and, after a quick restart, its
       copies. The writer also queued nothing for a frame decided while its
       port was stopped, so the copies of a short good frame that had ended
       before the stop were lost without a count, against *Loss*.
     - medium
     - Fixed. The writer marks only a frame that sees its port stopped
       between its header and its end beat, and queues and counts nothing for
       it. A frame whose end beat came first keeps its VLAN drop and has its
       copies queued, and the queues drop each at its head and count it in
       ``CNT_DROP_DISABLED``. When the writer sees the stop before the end
       beat, it holds the enqueue until that beat and queues nothing if it is
       bad. Two corners near the decision cycle are in the known issues.
     - top-level cases ``rx_stop_vlan_count`` (the stop from cycle -1 to 7
       of the frame), ``stop_before_decision`` (every cut frame once in
       ``CNT_DROP_CODE`` and never in ``CNT_DROP_VLAN``) and
       ``stop_after_end`` (every copy of a frame ended before the stop sent
       or counted once in ``CNT_DROP_DISABLED``)
   * - 82
     - The CPU injects a 1,500-byte frame that takes six of the eight pages of
       the CPU port's buffer, then a 1,400-byte frame whose header is taken
       and waits for room, and the CPU port is disabled or soft-reset while
       it waits. The inject path stayed in its wait through the stop and let
       the frame into the buffer once room came, while *Port enable and soft
       reset* drops a packet being injected at a stop of the CPU port and
       counts it in ``INJECT_DROPS``.
     - low
     - Fixed. A stop drops the waiting frame before any of it reaches the
       buffer manager, counts it once in ``INJECT_DROPS`` and discards its
       beats up to ``tlast`` once the port runs again, as for a frame cut
       while its data flows. The interface now names both cases, and the CPU
       port's bound checker asserts that such a frame never reaches the
       buffer manager and is counted once.
     - top-level case ``cpu_inject_stop_wait``, CPU port unit test (both
       kinds of stop while a header waits, with the pages coming free during
       the stop or at the restart)
   * - 83
     - ``AGING_PERIOD`` 1 gives a tick every 16 cycles, and a flush of the
       unicast table starts when the sweep has reached slot 100 and runs for
       hundreds of ticks. The age timer moved its slot on every tick, also on
       those that the sweep dropped because 15 visits were owed, and the
       sweep went on from that slot once it had caught up, so the slots of
       the dropped ticks were not visited in that pass. *Learning and aging*
       says that a busy engine delays the sweep but does not skip a slot.
     - low
     - Fixed. A dropped tick holds the timer's slot, so the next tick owes
       that slot again. After the flush the sweep goes on from slot 115, and
       the rest of the pass comes about 500 ticks late. The interface now
       says that a lost tick skips no slot.
     - top-level case ``aging_sweep_busy`` (entries inserted after the flush,
       each judged by whether the model's sweep visited its slot), lookup
       unit test (the flush at slot 100, entries of slots 300 to 600 gone
       and those of slots 850 to 1,200 kept)
   * - 84
     - Bound checkers fired on legal input in four ways.
       ``a_pps_width`` held a 1PPS pulse to the width in force at each cycle,
       so a second that starts inside a pulse, or a width written during one,
       failed it, while *1PPS* takes ``W`` of the cycle before the rise and
       lets such a second start a new pulse. ``a_order`` numbered frames in
       8 bits, so a copy to a stalled CPU that waited through more than 128
       frames of its ingress looked out of order. ``a_record_free`` counted
       bypass copies, although an oversize cut can pass their frame's page to
       the next frame a cycle later, while the copy's end beat is still on
       its way. The transfer checker found a frame by its free-running
       stamp, the same for every frame when the increment is 0, which *Time
       base* allows.
     - low
     - Fixed in the checkers, and the design was right. ``a_pps_width``
       follows each pulse from the second start that raised it, ``a_order``
       numbers frames in 16 bits and forgets a copy half the number space
       old, ``a_record_free`` leaves bypass copies out, and a header beat is
       traced to its record through the crossbar input that sent it, with
       its stamp still compared (*Proofs* in the design notes). What
       the checkers still take on trust is in the known issues.
     - top-level cases ``pps_pulse_restart``, ``oversize_random``,
       ``cpu_limit_order`` and ``timebase_frozen``, each of which failed only
       by these assertions before the fix
   * - 85
     - A 25G cut-through port receives a 500-byte broadcast whose copy to an
       idle egress takes the fast path in its decision cycle ``D`` while its
       copy to a busy egress must wait, and the port stops from ``D + 1``.
       The writer queues such a frame a cycle after ``D``, once the grant
       shows which copies were launched, and by then it judged the frame cut
       by the stop, so the waiting copy was neither queued nor counted, while
       *Port enable and soft reset* keeps the decision of a frame decided
       before the stop and counts each queued copy in ``CNT_DROP_DISABLED``.
       A copy queued before the stop that reached its head after the stop had
       cut its frame was dropped without a count as well.
     - medium
     - Fixed. The late enqueue takes the stop state of the decision cycle,
       for the CPU copy and every drop counter too, and a flushed queue head
       counts each copy, also when its frame ended bad. A frame that ended
       good before the stop now counts its VLAN drop. The interface now says
       that at 10G the stop rule means the final decision.
     - top-level cases ``stop_after_fast_decision`` (stops from ``D`` to
       ``D + 3``, with copies queued ahead and a CPU copy) and
       ``stop_decision_sweep`` (stops from ``D - 2`` to ``D + 4`` for every
       frame shape at both speeds and modes), buffer manager unit test (the
       late enqueue with and without copies ahead)
   * - 86
     - At 25G a run of frames that each last one receive word (runts closed
       by /T/ with /S/ in every valid word, or frames cut by the next /S/)
       put two beats a word, about 1.2 a cycle, into the receive MAC's output
       queue, which gives one a cycle. After about six such frames the MAC
       refused a /S/ for want of room and dropped that frame uncounted, good
       ones too, and a good frame behind such a run had its header leave
       the queue five cycles late, was still granted the fast path for
       cycle 15 and ran dry, so its copy left empty and stomped.
     - high
     - Fixed. A lane-0 frame that ends in its start word puts no beat into
       the queue, and a frame that ends with at most two data beats while
       its header still waits behind another entry is withdrawn, its entries
       skipped by the read pointer at no cost. Both are runts or code errors
       and keep their counts. No /S/ is refused, and a header leaves within
       three cycles of its word.
     - receive MAC unit test (the reported patterns and random runs at both
       speeds), top-level cases ``rx_one_word_runs`` and
       ``short_frame_storm``
   * - 87
     - A port's two bypass units took headers in turn, so when the frame two
       before had taken the fast path and was still sending, and the frame
       between was a runt or a cut frame, the next frame found its unit
       busy and was read from the buffer although its egress was idle.
     - medium
     - Fixed. A unit is free when idle, collecting, or draining its decided
       end beat. A header takes the free unit that the current frame does
       not hold, and otherwise the current frame's unit unless that frame
       asks for the fast path in the same cycle. The frame that loses its
       unit has then been decided without the fast path or has ended bad
       before its decision, and its final decision reaches no unit.
     - buffer manager unit test (a frame behind a runt and a fast-path frame
       two before it, at both speeds), top-level cases
       ``fastpath_after_runt`` and ``short_frame_storm``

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

The review of chained reads and of the reservation recomputed, and found to
hold, the counts of the service bound (64 rounds and 33 grants in the 32-port
build, 8 and 5 in the 4-port build), the bound in cycles from the interface's
formula with ``X`` = 660 (6,601,856 and 35,344 cycles), ``X`` itself when the
stream keeps up with a 10G egress with the trailer off (63 words of short
copies and a 1,518-byte copy take 656 to 665 cycles on the wire), the 13
copies of 64 bytes that a stream carries within its 64 words, and the rate of
such a chain at 25G (65 beats and one round in about 80 cycles against 113 at
the line rate, and a 1,518-byte copy read in about 96 cycles against 159). A
competing request sees at most one more copy chained, because the chain map
lags it by two cycles and chains on one stream are at least five cycles apart.
The prefill values of both tables (80, 68, 50, 14 and 96 words at MTU 1,518,
441, 369, 261, 45 and 448 at 9,216) and the 455 and 462-word sums against the
512-word egress FIFO hold for a chained copy as for a granted one, apart from
the speed changes of rows 39 and 40.

The review of the lane-0 start and the mended budget recomputed, and found to
hold, the strobe patterns at all 33 phases (successive 10G strobes four cycles
apart seven times in eight and five once, no three 25G strobes in a row), so
that after a lane-8 /S/ at 25G word 0 is due by 15 or 16, word 1 by 17 or 18
and word 2 by 18 or 19 when /S/ leaves at 15, and a cycle later at most when
it leaves at 16. Against these the 25G words of the budget have a cycle or
more, and the runt's word 0 none at the phase of row 32. The correctionField
over Ethernet holds in every case of the 25G table: untagged from the
pipeline with the old field in 13 (``t-2`` for /S/ at 15) and held ahead for
/S/ at 16, tagged by the late sum in 17 against a due cycle of 17 or 18 and
held ahead for /S/ at 16 with the old field in 14. After a lane-0 start the
second payload word goes with the strobe that takes /S/ and the UDP checksum
is ready from stage C in ``t+1``, when the third word is due at the earliest.
The lane-8 start of a stored message over UDP holds (old values taken by
``t``, correctionField in ``t+2``, checksum in ``t+3``, due by ``t+3`` and
``t+5``), also when the editor removes a VLAN tag, because the checksum word
then needs only the third and fourth received words. The 10G binding case holds in
both receive lanes (bytes 48 to 63 at the pins by 17, checksum word loaded in
21 against 23 to 27). The 10G runt of 40 bytes has word 0 in 13, word 1 by 17
and its end word by 18, due by 15, 19 and 23 at the earliest. A 25G to 10G
runt read from the buffer is whole in the FIFO before it launches, with its
end beat marked bad, so it leaves stomped or is dropped and never runs dry,
and a 10G to 25G runt is stored and so never sent. The deficit stays within 0
to 7, every window of ``d + 5`` to ``d + 12`` holds exactly one start in lane
0 or 8, and ``n`` gaps add up to between ``12n - 7`` and ``12n + 7`` when all
follow the second rule. This review did not work through the gap behind a
short PTP message cycle by cycle, because the documents do not say how many
words the framer holds besides its output register, and it did not review the
design of the transmit settings boundary, which is not in the design notes
yet, only the interface's rule (row 46).

The review of the handover recomputed, and found to hold, the counts of the
service bound with held grants (a held grant moves its egress pointer like any
accepted grant, and an ingress with a multicast reservation for the egress is
never given one, so 64 rounds and 33 grants in the 32-port build and 8 and 5 in
the 4-port build), the bound in cycles with ``X`` = 1,511 (8,453,632, 277,504
and 76,192 cycles) and ``X`` itself (159 words at 0.105 words a cycle, with a
10G egress draining 0.242), the spacing of 8.66 cycles for 64-byte frames at
25G, and the example's cycles (notice in 10, held accept in 11, first read in
13, release with the end beat in 15, go and the next header in 16, with one
connection per egress in every cycle). The prefill values (80, 68, 50 and 14
words at MTU 1,518 and 441, 369, 261 and 45 at 9,216) follow from ``k`` as
given. With the rate returned at the notice, the next stream of the same
ingress reads no earlier than five cycles later, after the four words left
have been read. On the crossbar input the round-robin lets the ending stream
send at most one beat for each beat of the next stream, so its last four beats
have crossed before the next copy holds the nine or more words that any
prefill below the frame's length needs. The fast path never meets a next
connection, because one exists only before the current end beat enters the
crossbar, so the current copy's /T/ has not left by ``D - 2`` and the egress is
busy under the interface's rule as well. Order per ingress, egress and class
held in the cases worked (a held copy from the ingress of the ending copy, and
a flooded unicast-class copy behind a held unicast copy, which needs a free
egress). The ending copy's frame is whole at its notice, so its verdict is
known, and a held cut-through copy whose frame ends bad before its go has not
sent /S/, so it leaves stomped or is dropped, as the interface allows. This
review did not work through a speed ``COMMIT`` between the notice and the
release beyond noting that it falls in the uncovered window of rows 39 and 40,
the CPU ingress's own streams, or the proofs and tests, which it did not read.

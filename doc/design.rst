Tugtupite-LLS design
====================

Tugtupite-LLS is a 32-port cut-through Ethernet switch core with a 33rd port
for the CPU, on one clock of 322.265625 MHz (3.103 ns). Every path inside moves
one 128-bit word a cycle, 41.25 Gb/s, so a 25G port has a speedup of 1.65 and
a 10G port of 4.125. The behaviour at the pins is specified in *Tugtupite-LLS
interface specification*. Here we explain how the inside works, as we would to
a new colleague.

Overview
--------

A frame comes in through its port's receive MAC, is classified by the parser
and looked up in a copy of the tables shared by a pair of ports. It is written
into the ingress port's own packet buffer and queued on a virtual output queue.
The arbiter connects ingress to egress through a 33 x 33 crossbar, and on the
egress side the frame passes the egress FIFO, the editor and the framer.

The trick for latency is the bypass. When a frame's egress is idle in the cycle
its lookup result appears, the arbiter grants it at once (the fast path), and
the words stream from the receive pipeline straight into the crossbar. The
frame is still written to the buffer, because other copies, or copies that a
late decision adds, are served from there.

::

   rx[p] -> RX MAC -> parser -> table copy (ports 2k, 2k+1) ---> arbiter <--- queue heads, egress idle
              |                                                     | grants
              +--> buffer manager[p] -- bypass | reads --> crossbar 33x33 --> egress FIFO[e] -> editor -> framer -> tx[e]
   CPU stream -> CPU port -> buffer manager[32] ------------>             +--> CPU egress FIFO -> CPU port -> CPU stream
   time base -> fixed-delay distribution -> every RX MAC and egress
   AXI4-Lite -> control and statistics -> settings, update engine (tables), counters

.. list-table::
   :header-rows: 1

   * - unit
     - directory
     - instances
     - main state
   * - receive MAC
     - ``rtl/rx``
     - one per port
     - alignment, CRC, SOF stamp
   * - time base
     - ``rtl/time``
     - one
     - time of day, free-running time
   * - parser and lookup
     - ``rtl/lookup``
     - parser per port, table copy per port pair, one update engine
     - unicast, multicast and VLAN tables
   * - buffer manager
     - ``rtl/ibm``
     - one per port and one for the CPU
     - 16 KiB SRAM, free list, 34 queues
   * - arbiter
     - ``rtl/arb``
     - one
     - connection per egress, round-robin pointers
   * - crossbar
     - ``rtl/xbar``
     - one
     - two register stages at the CPU output and one at a line output,
       where the editor's output register stands in for the second
   * - egress (FIFO, editor, framer)
     - ``rtl/egress``
     - one per port
     - egress FIFO, untag, PTP, trailer, deficit idle count
   * - CPU port
     - ``rtl/cpu``
     - one
     - CPU egress FIFO, event queue
   * - control and statistics
     - ``rtl/ctrl``
     - one
     - registers, shadow settings, counter RAM

Shared types and constants are in the package ``tg_pkg`` (``rtl/tg_pkg.sv``).
RAMs and synchronizers are only used through the wrappers in ``rtl/common``,
and the concurrent assertions sit in checker modules in ``rtl/chk``, bound to
the units. The reset synchronizer is built from two ``tg_reset_stage``
registers, the first at the top and the second inside each unit.

Arrays over 4,096 bits sit behind a RAM wrapper, which maps them to the RAM
macros of the PDK in synthesis. The time base and the statistics keep the two
flop arrays below, because every entry is read or written at once. Sizes are
for the 32-port build.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - array
     - bits
     - why it stays in flops
   * - port time registers (``tg_time_dist``), 33 x 152
     - 5,016
     - every port reads its own copy of the time in every cycle, and the last
       distribution stage sits next to each port
   * - counter accumulators (``tg_stats``), 33 x (2 x 26 + 21 x 12)
     - 10,032
     - every accumulator can take an increment in the same cycle

Frames inside the switch
------------------------

Inside the switch a word holds 16 frame bytes with byte 0 in lane 0. The
receive MAC strips the preamble and SFD. A start in lane 0 puts the DA in lane
8, so those frames are realigned by eight bytes, and the receive MAC can emit
two beats for one word.

Every frame crosses the crossbar and sits in the buffer as one header beat
followed by its data beats. The header holds only what is known at SOF: the
time-of-day stamp (low 32 bits of seconds, nanoseconds, a 16-bit fraction) and
48 bits of the free-running stamp in 2\ :sup:`-16` ns. Parse results are not
carried, because at 10G the bypass starts before the third word has arrived.
The editor parses each frame again for itself. Per-copy facts (untag bit, CPU
reason, whether the copy is cut through and its ingress SOF cycle) travel as
sideband of the beats.

Each beat has a sideband of header, start, end, byte count on the last beat
and error. On the crossbar it also carries a 2-bit stream number. The error
bit on the end beat is how a bad frame is marked, and the framer turns it into
an inverted FCS and /E/ on the wire.

Ingress
-------

Receive MAC
~~~~~~~~~~~

The receive MAC decodes /S/ in lane 0 or 8 and /T/ in any lane, and runs
CRC-32 over 16 bytes a cycle with any end position. Runts, frames over the MTU
(cut at the MTU) and code errors are marked bad like an FCS error, on the end
beat, which may trail the previous beat by up to two cycles so that the CRC
can be pipelined. No other beat waits for it. The SOF stamp is the time of the
/S/ cycle, plus eight byte times when /S/ is in lane 8, plus the port's receive
compensation. We form the stamps for both start lanes in every cycle from the
time and the registered offsets, and the decoded lane only picks one of them,
because the lane of /S/ is known late in the cycle and the stamp adders would
otherwise sit on the path from the receive pins. For the same reason the
output queue loads its two free slots past the tail in every cycle, enabled by
its count alone, and the late write strobes of the decode move only its
pointers, count and flags.

A /S/ inside a frame ends that frame with a code error and starts the next
one. A word then holds one end and one start, as it does when /T/ in lanes 0
to 7 is followed by /S/ in lane 8, so the output queue takes the cut frame's
end beat and the new header in the same cycle. A lane-0 start also brings
eight frame bytes, so its word carries the cut frame's last CRC operation and
the new frame's first one together. The FCS check gives the verdict of the cut
frame and restarts its CRC from the upper half of that word. There is no room
for a third frame, so a lane-0 /S/ inside a frame starts nothing when lanes 8
to 15 hold an end (the new frame would be shorter than eight bytes), and a
lane-8 /S/ wins over a lane-0 /S/ of the same word, whose frame would have no
byte. The new header waits in the queue behind the cut frame's end beat and
its verdict, so it leaves up to two cycles later than after a gap.

Frames that last one word could fill the output queue. Each puts two beats in
(its end and the next header) while the queue sends one a cycle, and at 25G a
/S/ can come in every valid word, 20 cycles in 33. We never refuse a start
for that. Instead the very short frames stay out of the queue:

* A lane-0 frame that ends in its start word holds at most eight bytes. It
  writes no beat at all, neither header nor data.
* A frame that ends with at most two data beats holds at most 32 bytes, for
  either start lane, so it is a runt or a code error whatever its bytes. If
  its header is still queued behind another entry when it ends, the frame is
  withdrawn. Every entry from its header to the tail, and the end beats of
  that cycle, turn void.

Both kinds keep their CRC operation and statistics event, so
``CNT_RX_FRAMES`` and their drop counter count them as usual. Only their
verdict is dropped, and a withdrawn frame gives back its entry in the frame
settings FIFO, where it is always the newest. The parser and the buffer
manager never see such a frame, which the interface allows for a frame that
ends bad before its decision.

The head of the queue is always a real beat, and a header never waits for a
verdict, so a header that is not at the head cannot leave in the cycle of the
withdraw. The queue keeps the newest header's slot and whether it is still
queued in registers, which makes that test a register compare. The read
pointer steps over void entries in the cycle that it leaves the entry before
them, and never spends a cycle on them. The next real entry behind the head
is found from the registered void flags ahead of time. The withdraw and the
write strobes come late from the pins, so, as with the free-slot loads, they
only choose between four read pointers (that next real entry, either slot
written now, or the tail) and set flags. They never reach the entries' beat
data, and the read pointer still points straight at the beat to send.

A header then leaves at most three cycles after its write, which is the wait
behind an end beat written in the same cycle and its verdict, as after any
frame that ends in the word of the next /S/. ``tg_rx_mac_chk`` asserts in
every simulation that no start the interface names is refused, that the queue
and the frame settings FIFO never overflow, that the head of the queue is a
real beat and that a header leaves within those three cycles.

Parser and table copies
~~~~~~~~~~~~~~~~~~~~~~~

Everything the unicast decision needs is in frame bytes 0 to 15: DA, SA and the
VLAN tag. The parser hands these to its table copy in the cycle the first word
arrives and classifies the frame when the third word (or an earlier end)
arrives. At 25G the third word comes early enough for the fast path, so the
final decision is the only one. At 10G it can arrive 13 cycles after /S/,
which is too late, so the fast path runs on an early decision from the first
word. When the final decision differs, the launched copies outside the final
map are stomped and missing copies are served from the buffer.

Each pair of ports shares one copy of the three tables, and the update engine
keeps one more, the master. In the 32-port build that is 17 copies of about
1.4 Mbit each. We pay this memory so that every DA lookup has a fixed latency
with at most one cycle of wait. Every cycle a copy serves one access, in this
order: a DA lookup of one of its two ports (a held one first), the oldest SA
lookup, then the oldest row write queued by the update engine. An SA lookup
not served within four cycles is dropped and counted. SA lookups go ahead of
row writes because the engine can post a write every other cycle, and SA
lookups placed behind such writes starved, which lost learn requests. Writes
can wait, since the engine reserves room in the copy queues before it starts
a learn.

The master and every copy are the same table store (``tg_table_store``): one
one-port RAM per way for each of the unicast and multicast tables, one for the
VLAN table, and the two stashes in flops. The store takes one access a cycle,
the init clear first, then a row write, then the reads its owner asks for, and
writes the rows and the stash at the same clock edge. Only the choice of
access differs between the two owners.

The unicast and multicast tables are two-way cuckoo hashes with four entries
per bucket. We sized them at 1,280 and 640 buckets per way, 25% above the 8,192
and 4,096 entries that must always fit, because a two-way table with four-entry
buckets fills to only about 95%. An eight-entry stash per table, searched with
the buckets, catches what cuckoo moves cannot place. The two bucket hashes are
different CRC-16 functions (polynomials 0x1021 and 0x8BB7), and the bucket
index is the hash times the bucket count, shifted down, never a divide. The
index comes from the top bits of the CRC, so the polynomial must carry the last
key bits well up into them. With 0x8005 it did not: keys that differ only in
their low bits, such as a vendor's block of MAC addresses or a run of
market-data groups, landed in about a third of the way-1 buckets, and a table
of such keys filled at about 65%.

The multicast bucket hashes the VID and the group's low 23 bits, which the
multicast MAC DA already carries, so the RAM read starts from the first word.
The match still compares the whole group once the IPv4 header is in. At 10G
the early decision uses the union of the maps of all entries with the VID and
those 23 bits, one entry in the normal case.

Update engine
~~~~~~~~~~~~~

The update engine is the only writer of the tables. It reads the master,
writes a whole bucket row (or one stash entry) to the master, and posts the
same write to every copy. Each copy queues up to four posted writes and
applies them in order in cycles without a lookup, so a row changes in one
cycle in every copy and a frame keeps the result of the one read it made.

Learning requests come from the SA lookups. A miss or a move sends a learn
request and a hit with its hit bit clear sends a refresh. They are held until
the frame ends and dropped if the frame is bad, so a bad frame never teaches
the table anything. The requests of all ports meet in the learn queue, one
slot per port and a four-deep FIFO filled round-robin.

Learns run in a four-stage pipeline (``tg_engine_learn``):

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - key
     - the request is taken from the learn queue and both bucket hashes are
       formed
   * - read
     - both master rows are read
   * - match
     - the key is searched in the rows and the stash, and the change is
       chosen: update in place, insert into a free slot, nothing, or a walk
   * - write
     - the row is written to the master and posted to the copies

A read waits while the write stage holds the master RAMs, which are one-port,
so learns that change the table go at most one every two cycles. A learn
that finds nothing to change takes no write slot. At exactly one new address
every two cycles any jitter in arrival builds a backlog in the learn queue,
so the rate we promise without loss is one every three cycles.

The request in the match stage read its rows one cycle before the write stage
wrote its own, so that write is forwarded into its search, row or stash entry
alike. Two requests on one bucket therefore always see each other, and two
requests for the same key are applied in queue order (the second finds the
first one's entry). A read starts only when the copies, the event queue and
the walk queue have room for every write and event ahead of it, so the stages
behind it never stall.

A new key whose two rows are full needs a cuckoo walk, which the pipeline does
not do. The learn leaves the pipeline without writing and waits in a two-entry
walk queue, and no new learn enters until the walk is done. A later learn of
the same key that is already in flight sees the same full rows, since the
pipeline only fills slots, so it follows into the walk queue in order.

Table commands, aging visits and walks run in the slow path
(``tg_engine_front`` with the walk and sweep modules), one at a time: a
table command first, then a due aging visit, then a walk. While one of them
waits or runs, no learn enters the pipeline, and the slow path starts only
once the learns in flight have reached every copy. A command, visit or walk
therefore never meets a learn on the same entry, and waits at most a few
cycles for the pipeline to drain. A walk moves at most eight entries and
writes each entry's new place before clearing its old one, so every entry can
be found in every copy in every cycle. A slow-path write waits until no copy
holds any write, so a command completes only when every copy has applied it.

Learned and moved events of the pipeline wait in an eight-entry retire queue
until every copy holds their write. Each entry counts the writes posted after
its own, and the copies report their deepest write queue. Once that depth is
no more than the count, every copy has applied the write and the event goes to
the CPU port.

The sweep timer counts the visits that fall due while the engine is busy, up
to 15, so a long command delays the sweep but does not make it skip a row.
A tick that finds 15 visits owed is dropped and holds the timer's slot, so
the next tick owes that same slot. A flush of about 8,300 cycles at
``AGING_PERIOD`` 1 that finds the sweep at slot 100, for example, leaves
slots 100 to 114 owed, and the first tick after them owes slot 115. The rest
of that pass comes about 500 ticks late. Learning delays a visit only by the
drain of the pipeline.

Buffer manager
--------------

Each port and the CPU port have 16 KiB in four one-port banks of 256 x 128
bits, interleaved by word. The write never stalls, and a read that meets the
write on a bank waits one cycle. Pages are 256 bytes (16 words). The free list
is a FIFO of page numbers, with a page link table and a frame descriptor
indexed by the frame's first page.

Frame tables
~~~~~~~~~~~~

A frame is named by its first page, so every per-frame table has one entry per
page. Most of them are read in the same cycle at every queue head (34 heads),
by the read streams and by the page walks, so they stay in flip-flops. The
facts that only a starting read stream needs sit in a two-port RAM behind the
RAM wrapper, written once when the frame is queued and read in the cycle the
stream starts. The sizes below are per buffer manager in the 32-port build
(64 pages).

.. list-table::
   :header-rows: 1

   * - table
     - bits per frame
     - bits
     - kept in
     - read by
   * - page links
     - 6
     - 384
     - flip-flops
     - read streams, both page walks
   * - write state (end, bad, bytes, words, pages, last page, walk start)
     - 37
     - 2,368
     - flip-flops
     - every queue head, read streams, page walk
   * - speed and cut-through flag
     - 2
     - 128
     - flip-flops
     - every queue head
   * - queue links (two lists)
     - 12
     - 768
     - flip-flops
     - every queue head
   * - multicast residual map and class
     - 34
     - 2,176
     - flip-flops
     - multicast head, enqueue
   * - references, CPU-queue and flush marks, free pending
     - 6
     - 384
     - flip-flops
     - every frame at once
   * - read facts (SOF cycle, untag map, CPU reason, VID, speed, MTU words)
     - 68
     - 4,352
     - RAM
     - a starting read stream
   * - free list
     - 6
     - 384
     - flip-flops
     - its head

No array of the buffer manager above 4,096 bits is kept in flip-flops.

Page accounting
~~~~~~~~~~~~~~~

A stored frame starts on a fresh page and takes one header word plus one word
per 16 bytes, so a frame of L bytes takes ceil((L + 16) / 256) pages.

A lane-8 frame whose /T/ falls in lane 0 ends with an empty end beat. The
writer stores no word for that beat and marks the word before it as the end,
because a stored empty word would need a page more than admission reserved
whenever L + 16 is a multiple of 256. A read stream that has already sent the
word before it, not knowing it was the last, sends the empty end beat itself
without a RAM read.

.. list-table::
   :header-rows: 1

   * - frame
     - words
     - pages
     - note
   * - 64 bytes
     - 1 + 4 = 5
     - 1
     - 11 words of the page unused
   * - 1,518 bytes
     - 1 + 95 = 96
     - 6
     - fills six pages exactly
   * - 9,216 bytes
     - 1 + 576 = 577
     - 37
     - the last word spills into a 37th page

Admission happens at SOF, for every port including the CPU, and reserves the
pages that a frame of the ingress MTU would need. With the default MTU of 1,518
that is 6 pages, so a 64-byte frame reserves 6 and returns 5 at its end. With
an MTU of 9,216 it is 37 of the 64 pages.

Back-to-back jumbo frames show why pages must go back early. If a 9,216-byte
frame held its 37 pages until its last copy had left, the next jumbo frame
would find only 27 free pages at its SOF and be dropped, and every second frame
would be lost. So a page is freed as soon as it has been written and no
remaining copy can need it. A frame that went out only through the bypass frees
its pages almost as fast as they fill.

Pages go back by three routes, and each page of a frame takes exactly one.

* While no copy of the frame is queued, the writer frees the pages behind
  itself.
* A copy that leaves its queue for good while the frame has no other
  reference than the writer is read by its stream alone. This is every
  unicast copy of a frame without a CPU copy, and the last multicast copy once
  the others have ended. The queues check the references a cycle after the
  take and tell the reader, which cannot yet have left the frame's second
  page. From then on the stream returns a page in the cycle after it issues
  the read of the next page's first word. The page is free for admission a
  cycle later, two cycles after that read.
* When the last reference goes, the queues' page walk frees the first page
  and the rest, starting where the writer stopped or, after a sole stream,
  at the last page. The first page names the frame, so no other route frees
  it.

A page passed by a sole stream goes to the free list ahead of the walk, which
waits that cycle. A frame read by two streams at once keeps its pages until
the later one ends. With 9,216-byte frames back to back at 25G to one idle
egress, each frame is read cut-through by one stream close behind the writer,
so at the next SOF it still holds its first page and the few pages between
the stream and the writer.

Queues
~~~~~~

Each buffer manager keeps 33 unicast virtual output queues and one multicast
queue, as lists of frames. The multicast descriptor holds the residual port
map and the number of copies still outstanding. The CPU copy of any frame
always goes to the CPU queue and never into a multicast residual map, so a CPU
that stops reading holds up nothing but its own queue. CPU copies are dropped
at enqueue while the ingress's CPU queue holds ``CPU_PAGE_LIMIT`` pages or
more.

Order per ingress, egress and class follows from the queues being FIFOs and
from three rules. The fast path to an egress needs zero queued copies from that
ingress to that egress, of either class. Order alone would only need the
frame's own class, but the interface's idle rule counts every copy decided
earlier, so the writer ORs the VOQ map with both maps of the multicast queue.
A unicast frame goes to the
multicast queue, behind the flood, while any unicast-class copy for its egress
(flooded or diverted earlier) is still there. A queued flooded copy waits until
the unicast queue to its egress is empty.

A queue head is eligible when it is complete and good, or, for cut-through,
once ``CUT_WORDS`` words are written, the ingress is in cut-through mode and
the egress is neither faster than the ingress nor the CPU. A bad frame leaves
the head without a transfer.

Streams
~~~~~~~

A stored copy read at a 10G egress's pace would hold a single crossbar input
for about 400 cycles, so each ingress drives up to four streams into its
crossbar input at once, interleaved word by word. Streams 0 to 2 are read
streams, and stream 3 is kept for the bypass, so a fast-path grant never waits
for a read to end. An ingress reading three stored copies to 10G egresses still
sends a frame to an idle egress at its launch cycle. The bypass beats always go
first, and the words that arrived before the grant wait in an eight-beat
holding FIFO. Each ingress has two bypass units, and a header normally takes
the one that the frame ahead of it does not hold. At 25G the lookup result of
a 64-byte frame appears only after its last beat, and the next frame's header
can arrive a cycle later, while the first unit still waits for its grant or
drains its holding FIFO. With one unit that second frame would miss the fast
path and leave 7 to 13 cycles late. Both units send on stream 3, and they never
hold it at once. A unit sends its last beat within a few cycles of the frame's
end at the receive pins, and the next frame is decided no earlier than seven
cycles after its own /S/. The writer asks for the fast path only while neither
unit holds the stream, or in the cycle in which the unit that holds it sends
its decided end beat, and the arbiter likewise takes the release of that beat
as a free stream. A granted unit sends nothing before the second cycle after
its grant, so the two frames never mix. Had they met sooner, the later frame
would be read from the buffer.

The unit that the frame ahead does not hold can still be sending the frame two
before. For example, a 65-byte frame A at 25G is decided about its end, and
its six beats then drain from the holding FIFO for six cycles, in which a
30-byte runt R and the header of the next frame B can both arrive. A unit is
free for a header while it is idle or collecting, and also in the cycle in
which its decided end beat drains from the holding FIFO. When the other unit
is not free, B's header takes R's unit, as long as R does not ask for the fast
path in that cycle. R has then either been decided without the fast path, or
has no result yet, and a frame whose next header comes before its final result
has ended bad, so R is closed without a fast path (see below). If R does ask
in B's header cycle, the stream was free or being released by a decided end
beat from a holding FIFO, and either way A's unit is free. Every header
therefore finds a unit. The fast request comes late in the cycle, so it feeds
only the unit choice registers and the holding FIFO, never the request pin or
the stream release. ``tg_ibm`` keeps which unit holds the frame being received
and which holds the closed frame before it, if any. A closed frame whose unit
was taken has no copy in flight, so its final decision goes to no unit and
cannot reach the stomp map of the frame that unit still sends. In
``tg_ibm_chk``, ``a_header_finds_unit`` asserts that every header finds a
unit, ``a_fast_grant_unit_waits`` that every fast grant finds the unit that
asked still waiting for it, and ``a_decide_own_unit`` that each decision
reaches exactly the unit that holds its frame.

A runt, or a frame cut short by a code error or a port stop, can end before
its own lookup result, and then the next frame's header comes first. The
lookup answers frames in order, so the writer closes the short frame at that
header and keeps a small record of it. Every result up to that frame's final
one is the closed frame's. The frame is bad and its verdict came before its
decision, so it takes no fast path, its buffered copies are never queued, and
the header releases its pages at once. Only copies that a 10G early result
launched before the close are still open. They wait in the bypass unit that
collected the frame, and the final result stomps those outside its map and
lets their end beats go. The new frame's own results follow, and its fast
path finds the bypass stream free. For example, a 31-byte frame at 25G with
/S/ in cycle 0 ends in cycle 3 and is decided in cycle 7 or 8, while the next
frame's /S/ can come in cycle 5. If a second short frame were closed while the
first still waited, or a result never came within 32 cycles of the SOF, the
writer would end the older record and stomp its launched copies.
``a_final_before_header`` in ``tg_ibm_chk`` asserts that neither happens and
that a frame is closed only when it ended bad.

A runt decided just before the next frame's header is not closed. It takes the
fast path like any frame, and its stomped copy drains from the holding FIFO
while the next frame is decided. For example, a 49-byte runt at 25G with /S/
in lane 8 of cycle 0 is decided in cycle 8 and sends its five beats in cycles
10 to 14. The next frame, whose /S/ shares the word of the runt's /T/ in cycle
6, is decided in cycle 14, the cycle of the runt's end beat, and takes the
fast path because that beat frees the stream. Were the stream freed a cycle
later, that frame would be read from the buffer and leave about 13 cycles
after its launch cycle (``runt_late_decision_idle`` and ``runt_next_decision``
cover it). The fast request itself says that it comes behind the leaving end
beat (``stream_ending``), and the arbiter takes that in place of the stream's
release, which the reader gives too late in the cycle for the fast grant. Only
an end beat that drains from the holding FIFO counts, as the runt's does. One
that passes straight from the receive beat is itself too late, so a frame
decided in its very cycle is read from the buffer.
``a_fast_ending_released`` in ``tg_arbiter_chk`` asserts that the two come
together.

Each read stream sends a header beat and then data, never ahead of the
writer, and is paced by credits from its egress FIFOs. A read stream is
admitted only while the line rates of the ingress's active read streams add up
to at most 37.5 Gb/s, which leaves room for header beats and bank conflicts.
The fast path is never refused for this budget. A stream to the CPU is
charged 10G, although the room check lets it run at the reader's pace,
because it takes its turn at the crossbar input like the others and a CPU
stream that got only the cycles left by the others could wait for ever
behind a loaded ingress. A read stream that has read its frame can go on with
the next head of its queue without a release (see `Chained reads`_).

Prefill
~~~~~~~

A copy read from the buffer has to build up a margin in its egress FIFO before
the framer starts it, because the read stream can be slower than the egress
line. The reader puts the margin, ``prefill_words``, on the header beat, and
the egress launches the copy once its FIFO holds that many words or the end
beat. The margin covers a frame of the ingress MTU, whose length we do not know
while it is still arriving, at the read rate that is left to the stream in the
worst case. For a frame from the CPU we take MTU 9,216 instead, whatever the
CPU port's ``PORT_MTU``, because the inject header allows up to 9,212 bytes
plus the FCS and admission of CPU frames does not look at the MTU.

That rate follows from the crossbar input, which takes one beat a cycle. The
bypass goes first and takes at most 68% of the cycles at a 25G ingress (65-byte
frames, six beats in 8.8 cycles) and 27% at 10G. The read budget lets an
ingress run at most one other stream beside a stream to a 25G egress, and at
most two beside a stream to a 10G egress, a stream to the CPU counting as a 10G
one, and they share what is left round-robin. So a 25G stream from a 25G
ingress is guaranteed 0.158 words a cycle against 0.606 drained by its egress.
A frame of W words launched with P words in the FIFO cannot underrun if P is at
least W (1 - r / d), where r is the read rate and d the drain rate. We round
that fraction up to sixteenths and add eight words for the round-robin phase,
the prefetch and bank conflicts::

  W = (MTU + 31) >> 4
  P = min(W, ((W * k + 15) >> 4) + 8)

.. list-table::
   :header-rows: 1

   * - ingress to egress
     - 1 - r / d
     - k
     - P at MTU 1,518
     - P at MTU 9,216
   * - 25G to 25G
     - 0.740
     - 12
     - 80
     - 441
   * - 25G to 10G
     - 0.566
     - 10
     - 68
     - 369
   * - 10G to 25G
     - 0.401
     - 7
     - 50
     - 261
   * - 10G to 10G
     - 0.002
     - 1
     - 14
     - 45

The product W k is a shift and an add, so no divide is needed, and the reader
computes P in the cycle after the stream starts, from the frame facts in the
RAM. A copy to the CPU gets P = W. P is never above ``EGRESS_PREFILL_WORDS``,
what the egress FIFO can take. The worst case, 441 words, needs an egress FIFO
of 455 words (P, the 8-word room margin and six cycles in flight). The FIFO
holds 512 words and the limit is 448, so every MTU up to 9,216 bytes is
covered.

The rule rests on the read budget. If the budget lets more streams share an
ingress, k has to be worked out again.

Speed changes
~~~~~~~~~~~~~

A ``COMMIT`` can change a port's speed while its copies are read, chained or
about to leave, and the interface specification says that no copy may then be
cut short or sent at two speeds. The rates behind the prefill rule come from
both speeds of a stream, so we watch both sides.

A copy's own speed is fixed once its /S/ has left, because the PCS models
change pattern only between frames, and the transmit model no sooner than
seven cycles after the ``COMMIT``'s write cycle. The framer takes a launch
decision from the committed speeds of the cycles before it, so a copy is
always prepared for at least the speed of the pattern that sends it. All the
work below therefore happens before /S/, where waiting costs only latency.

*Egress raised under a read.* A stream granted for a 10G egress holds 4 units
of the budget, so two more 10G streams may share its ingress. If the egress
goes to 25G before the copy's /S/, the copy is drained at 0.606 words a cycle
by a stream that is only sure of 0.105 (25G ingress, a full bypass and three
streams) or 0.243 (10G ingress). The reader works out, when it loads a frame's
facts, a second prefill with ``k`` = 53/64 or 10/16 for that case, and from the
cycle it sees the stream's egress faster than the speed of its grant it sends
that figure on every beat, until the stream starts again. The egress launches
a copy once its FIFO holds the larger of the header's prefill and the newest
beat's, or the end. After a rise of its own committed speed it asks for 488
words (``EGRESS_RAISED_PREFILL_WORDS``) or the end, for 16 cycles and then
until the next beat is written. The 16 cycles cover the reader and the
crossbar, so that beat carries the raised figure. We wait for a beat rather
than for a fixed time because a raised stream from a 25G ingress gets about
one cycle in ten and can send nothing for longer than the guard, and the
beats that were already on their way carry the old figure.

The raised row of a 25G ingress counts in sixty-fourths. With sixteenths it
would be k = 14 (0.875 against the exact 0.826), and at MTU 9,216 that asks
for 513 words, more than the egress FIFO can take. Cut to 448, the copy would
run dry about 30 words before its end. With 53/64 the figure is 486, and the
FIFO reaches it, since room holds while it holds 497 words or fewer, even with
six more in flight. So we hold the copy a little longer instead of dropping
it. For example, a 1,518-byte copy from a 25G ingress granted at 10G gets
P = 68, and 88 once its egress is raised. The case ``raised_prefill_jumbo``
builds a stored 9,216-byte copy launched at its raised prefill beside two
other streams and a full bypass of 65-byte frames.

The arbiter does not take the budget again when a stream's egress speed
changes, and this cannot over-subscribe the read port. The prefill rule rests
on the number of streams that share the crossbar input round-robin, not on
their rates, and the budget bounds that number. With a raised stream still
counted at 4 units, a 25G stream (10 units) is granted only while no third
stream runs, so it has the one other stream that its own ``k`` assumes.
Streams to 10G egresses keep their third of what the bypass leaves, because
round-robin gives the raised stream no more than the others. The raised
stream itself is covered by its raised prefill, which assumes three streams
and a full bypass. A stream lowered to 10G has reserved more than it needs,
which only costs admissions, and a stream whose egress changed speed is never
chained.

The grant carries the speed for which the arbiter took the budget
(``rate_fast``), and the reader takes the stream's speed from it. It used to
sample the speed map itself a cycle later, so a ``COMMIT`` in that cycle could
give a stream a budget and a prefill of two different speeds.

*Fast-path copy raised before its launch.* A fast-path copy of a 10G frame is
fed by the bypass at 10G, so it cannot leave a 25G egress at its launch cycle.
The framer notes any 25G committed speed of its egress from the cycle before
the grant (three cycles of history at the launch notice) to its launch cycle,
and then holds the copy instead of sending /S/. The copy is started like one
from the buffer, once the FIFO holds 448 words of it or its end. A 10G bypass
fills 0.242 words a cycle, so 448 words last 739 cycles at 25G, in which
another 179 arrive, more than the 129 that a 9,216-byte frame has left. The
editor sees an ordinary late /S/, so its transparent clock and settings logic
are unchanged. The framer reports the hold with the copy's source port, and
the buffer manager of that port adds up the holds of all egresses in each
cycle for ``CNT_SPEED_HOLD``, because the copies of one frame to several
raised egresses are held in the same cycle.

*Ingress raised.* A 10G ingress committed to 25G starts filling its bypass
with up to 68% of the crossbar input, while a copy whose read began at 10G has
a prefill worked out for 27%. Once that copy's /S/ has left nothing can make
up for it, so the writer gives no fast path for 4,096 cycles from the SOF of
the first frame received at 25G after one at 10G. The ingress's older copies
are read meanwhile with no bypass beside them, at a third of the crossbar
input or more, and a 9,216-byte copy paced by a 10G egress (0.242 words a
cycle) is read within about 2,400 cycles. A copy whose read begins after the
``COMMIT`` already takes the 25G side of ``k``, because the reader takes the
ingress side from the faster of the speed at the frame's SOF and the speed
committed now. A 1,518-byte frame stored at 10G for a 10G egress so gets
P = 68 rather than 14.

A speed that goes down needs nothing. The copy is drained more slowly than
its prefill assumed, a fast-path copy of a 25G frame at a lowered egress leaves
at its launch cycle while the FIFO takes the difference (at most 347 words of a
9,216-byte frame), and a chained copy still needs its stream's speed to be the
egress's, as before.

Arbiter and crossbar
--------------------

The normal path is a single-iteration request, grant and accept (iSLIP with
one iteration), and each step has its own register stage so that no path
crosses the 33 x 33 array more than once in a cycle.

.. list-table::
   :header-rows: 1

   * - stage
     - work
     - registers
   * - request
     - each queue head is masked by what its ingress can take now (a free
       stream and read budget, room at the CPU egress, both ports enabled)
     - ``unicast_request_q``, ``multicast_request_q``, the copies that can be
       watched
   * - grant
     - every egress picks one requesting ingress round-robin, whether or not it
       is free
     - ``grant_q``
   * - accept
     - every ingress takes the grant of its reserved copy, or one unicast grant
       round-robin, or the multicast grants of one speed, from free egresses
       only, and the fast path overrides it
     - connection, grant, stream and budget state

Pointers move only on accept. The release of a stream only clears the busy
bits of its egresses and its stream, and the grant stage keeps picking for a
busy egress, so a transfer that ends in cycle ``t`` lets the accept stage
connect the egress again in cycle ``t + 1``. Back-to-back transfers at one
egress are therefore at most one idle cycle apart. The arbiter keeps its own
registered copy of the speed map and, for the request stage, of the enable
map, one cycle behind the switch's, so that the wide masks do not load the
registers that every buffer manager reads. The accept stage and the fast path
use the enable map as it is, so a stopped port gets no grant from the next
cycle on. A normal grant carries the speed for which its budget was taken
(``rate_fast``), and the reader uses that rather than a sample of its own. The read budget of an ingress is counted in units of 2.5 Gb/s: 15
units in all, 4 for a 10G stream and 10 for a 25G stream. A stream is freed
and its rate returned in the cycle after its release.

The fast path works in the cycle the lookup result appears (``D`` in the
interface specification). Every egress in the frame's map that runs at the
frame's speed, is idle (no connection, no grant in flight, FIFO, editor and
framer empty) and has no other requester in that cycle is granted to the
ingress, provided its bypass stream is free. Three speed checks, split over
two units, settle what runs at the frame's speed. The buffer manager asks only
for egresses whose registered speed, the committed speed of ``D - 1``, is the
frame's, and only while its own port's committed speed of ``D - 2`` is still
the frame's. The arbiter grants only where its own copy of the speed map, of
``D - 2``, gives the egress and the ingress port the same speed. Together they
give the rule of the interface specification: the egress at the frame's speed
in ``D - 2`` and ``D - 1``, and the ingress port in ``D - 2``.

The buffer manager's check of its own port matters in one case only. Two
``COMMIT`` writes with a shadow write between them, all between the frame's
SOF and ``D - 3``, can move both ports to the other speed by ``D - 2`` and
bring the egress back to the frame's speed in ``D - 1``. The other two checks
then pass, and without the third the copy would be granted on the fast path
where the specification reads it from the buffer. For example, take a 10G
frame from port 0 with ``D = 7`` to port 2 at 25G. A ``COMMIT`` in write cycle
-2 raises port 0 to 25G from cycle 0, a shadow write lowers port 2, and a
``COMMIT`` in write cycle 4 puts port 2 at 10G from cycle 6. The top-level
case ``fast_path_speed_commit`` sweeps the three writes around the frame.

All fast-path copies of a frame are granted in one cycle and share that
stream. The remaining copies are queued. A normal grant that has stood at an egress
for a full cycle counts as a grant in flight. Until then the fast path wins
the egress, as the interface specification states for a copy queued in the
same cycle, and after that the normal path keeps it, so a run of fast-path
frames cannot hold a queued copy back.

The interface specification gives the idle test at the pins, from the strobe
that took the previous /T/. The framer counts as empty in the cycle after that
strobe when at least four lanes of the word follow /T/, and otherwise in the
cycle after the next strobe, which sends an idle word. The egress registers its
idle flag, so the arbiter sees it one cycle later again, in cycle ``T + 2``.
The framer needs the four lanes so that a bypass frame launched in lane 8 at
its launch strobe never shortens the gap below the deficit idle count allows.

Chained reads
~~~~~~~~~~~~~

A queue served one copy per grant costs about seven cycles a copy on top of its
beats: three from the grant to the header beat, and four from the release to
the next grant, because the rate comes back a cycle after the release and the
request and grant stages each register it. The budget allows one 25G read
stream per ingress, so a backlog of 64-byte copies to one 25G egress would
drain at about one copy in 13 cycles, below the line rate of one in 8.66.
Back-to-back frames from one ingress to one egress build such a backlog,
because from the second frame on the egress still holds the previous copy when
the next one is decided.

So a read stream goes on with the next head of the queue it serves, without a
new round. From the cycle in which a stream has issued the last read of its
frame until the cycle in which that frame's end beat leaves, the queues may
hand it the head of the same queue. The stream keeps its number, egresses,
connection and budget, sends no release, and reads the new frame from the next
cycle on. The head's first page is the frame's own number, and the queue head
already points at it because the previous copy was popped at its grant, so
nothing has to be looked up first. The header facts of the chained frame come
from the frame RAM a cycle later and wait in a second register until the end
beat of the previous frame has left, which keeps the two frames' sideband
apart while both are in the prefetch FIFO.

A head is chained onto a stream when all of these hold:

* it is eligible now, by the same test as its request (the registered request
  lags a pop by a cycle);
* for a unicast stream it is the head of the stream's own VOQ, and for a
  multicast stream it is the multicast head with a ready copy for every egress
  of the stream, which then leave its residual map as they would at a grant;
* the arbiter's registered chain map (``arb_ibm_chain``) has that egress open
  for that class. It is open while no other ingress requests the egress, the
  ingress's own head of the other class does not request it, and the ingress
  holds no reservation for another copy. The requests are the buffer
  managers' own, before any masking, so an ingress that wants the egress stops
  the chain even while it has no free stream;
* the stream has read fewer than ``CHAIN_WORDS`` (64) words since its grant;
* no grant reaches the ingress in that cycle, because the grant owns the frame
  RAM read then.

One head is chained a cycle, and streams to the CPU never chain. Order holds
because a chained copy is the head that the next grant of the same queue would
have taken. The bound checker in ``tg_ibm_chk`` counts the frames each stream
owes and asserts that a stream is chained only while it owes its current
frame, only to egresses the chain map has open and never beside a grant, and
that it is released only once it owes nothing. Chained copies also go through
its order check.

A chained 64-byte copy costs five beats, and the reader issues one word a
cycle, losing a cycle now and then to the writer's bank. A stream carries up to
13 such copies, the granted one and 12 chained, before its 64 words run out,
and then goes back to the arbiter, which costs about seven cycles. That is 13
copies in about 80 cycles against 113 at the line rate. The words read ahead
wait in the egress FIFO (512 words) and cover the round. For longer frames the
round is a smaller share of the copy, and a 1,518-byte copy is read in about 96
cycles against 158 at the line rate. In ``make test`` every frame of 25G
bursts of 64, 96 and 256-byte frames from one ingress, and of 64-byte frames
to a group of two egresses, leaves with mean gaps of 11.99 to 12.00 bytes
(cases ``ptp_sync_rate`` and ``burst_rate``). A chained copy carries the
prefill of its own frame, worked out as at a grant, so the prefill rule is
unchanged.

Chaining adds no grant and no round, so the counts of the service bound hold
as they are. It lengthens ``X``, the time from a grant to the release of its
stream, because no copy is chained once a stream has read 64 words, so up to
63 words of earlier copies can go ahead of the last one. The chain map is two
register stages behind a new request, so a competing ingress can see at most
one more copy chained before the stream ends.

The stream releases with its end beat, in the cycle that beat enters the
crossbar (see `Handover between sources`_), not when its last word is read.
A grant whose queue head was dropped after its request, for a port stop or a
bad frame, starts an empty stream that sends no beat. It is released two
cycles after the grant reaches the ingress at the earliest, because in the
cycle after the grant the arbiter's request register can still hold the
dropped head and would grant the freed egress to it again.
Up to four words can wait in the prefetch FIFO after the last read, but they
leave at the same share of the crossbar input as the reads, so ``X`` is still
set by the read rate. The slowest rate a stream is guaranteed is that of a
25G ingress to a 10G egress beside two other 10G streams and a full bypass,
about 0.105 words a cycle (the 25G to 10G row of the prefill table). The
egress FIFO does not hold such a stream back, because a 10G egress drains
about 0.242 words a cycle. A grant can also be held while the copy ahead at
its egress sends its last four words, about 38 cycles at that share. With
frames of up to 1,518 bytes (W = 96 words) the worst stream therefore waits
for 4 words and sends 63 + 96, so ``X`` is about 163 / 0.105, or 1,549
cycles. When the stream reads faster than its egress drains, the wire sets the
pace instead, and the same copies leave a 10G egress in about 718 cycles even
with the appended trailer. At MTU 9,216 (W = 578) the read-limited sum gives
about 6,128 cycles.

The chain map is two bits for every pair of ingress and egress, and in the
32-port build it adds about 2,100 registers and 16,000 cells to the arbiter
(``make synth-unit UNIT=tg_arbiter``). Only the ingress that holds an egress
can chain on it, so two bits per egress, worked out for its connected
ingress alone, would do the same work for less. That form has not been tried.

Handover between sources
~~~~~~~~~~~~~~~~~~~~~~~~

Chaining only helps while one ingress has the egress to itself. When several
ingresses share an egress, each copy used to cost its beats plus the release
to grant path (two cycles in the arbiter) plus the next source's own grant to
header path, about 13 cycles for a 64-byte copy against 8.66 at the line rate
of a 25G egress. We now hand the egress over while the current copy is still
ending, so the next source's header follows the current end beat with no idle
cycle.

A unicast read stream gives an ending notice (``ibm_arb_release.ending``) in
the first cycle in which every word it has left to read has room in its
prefetch FIFO (or it has read them all), has no chained frame in the prefetch
FIFO and the arbiter's chain map has its egress closed. Its frame must be whole
for the first test, because only then is its length known. The chain map is
the same register the queues read, so a stream that could still chain gives
no notice. Once it has given one, the reader offers it no chain until it starts
again, even when the chain map opens later, so the rate it returned is never
spent twice.

The notice does two things. The stream's read rate goes back to the ingress's
budget at once, so the ingress can be granted its next copy, to any egress,
while this one is still read. That is safe for the prefill rule because the
words left (at most four) are read within a few cycles whatever the egress
does, and the next stream of the ingress needs at least five cycles from the
notice to its first read, so the two share the reader only before the next
copy can have reached its prefill. The arbiter also marks the egress ending,
and from the next cycle the accept stage may take one unicast grant for it
while it is still busy. It never takes one for an ingress that holds a
multicast reservation for that egress, because the reserved set needs a free
egress and the pointer would pass the ingress. The grant goes into a second
connection register per egress (``next_src_q``, ``next_stream_q``) and reaches
the ingress with ``hold`` set. The held stream reads its frame into its
prefetch FIFO as usual but sends no beat, no release and no ending notice.

The release of the current copy comes with its end beat, which enters the
crossbar in that cycle. The arbiter then loads the next connection into the
crossbar connection and raises the held stream's bit in ``arb_ibm_chain.go``,
both registered, so in the next cycle the crossbar listens to the new source
and the held stream sends its header. The crossbar keeps one connection per
egress, and an egress never takes two sources in one cycle.

For example, take 64-byte copies from ingresses 1 and 2 to egress 5. Copy A
from ingress 1 gives its notice in cycle 10, with three words left to read.
The standing grant of ingress 2 is accepted in cycle 11 and reaches it in
cycle 12, and its header and first words are read from cycle 13. A's end beat
leaves in cycle 15 with its release, the go reaches ingress 2 in cycle 16, and
its header enters the crossbar in cycle 16, right behind A's end beat.

What remains per copy is the copy's own beats, the read issue (one word a
cycle, shared with the other streams of the ingress and losing a cycle to the
writer's bank now and then) and the egress's own gap. Multicast copies, copies
to the CPU egress and the fast path keep the old rule: they take only an
egress that is not busy, and an egress with a next connection pending counts
as busy at the pins. A held grant is a normal grant of the round, so the counts
of the service bound are unchanged, and the exclusive-egress proof follows the
next owner as well as the owner. The time from a held grant to its release
also covers the wait for the copy ahead, which has at most four words left to
send when the grant is made, and ``X`` of the service bound includes it (see
`Chained reads`_).

With the handover, uniform random unicast of 64-byte frames at 90% load on 8
ports delivers every frame of 2,500 per port (case
``uniform_random_sustained``), where the egresses used to reach only about
two thirds of the line rate and about a quarter of the frames were dropped at
admission.

Reservation
~~~~~~~~~~~

Round-robin at the egresses alone does not bound the wait of a queue head. An
ingress whose read streams are all busy asks for nothing, so the egress pointer
passes it, and when a stream frees, another head of the same ingress can take
it first. This can go on for as long as the ingress stays loaded.

We therefore let every ingress watch one of its requesting copies at a time.
The copies are the unicast and multicast copies to each Ethernet egress (64 in
the 32-port build), taken round-robin from a pointer that moves past each copy
it watches, and the watch moves on when that copy is granted or its request
drops. The CPU egress is left out, because its grant also waits for the CPU
(see `Claim of the CPU egress`_). A watched copy that has waited
``RESERVE_AGE`` cycles (128, or 8 in the 4-port build so that proofs stay
short) is reserved. While the reservation holds:

* the reserved copy asks for its egress once the ingress has a free read
  stream and the budget for its speed,
* other copies of the ingress ask only while a second read stream is free and
  the budget covers them on top of the reserved rate.

The fast path has its own stream and is never held back by a reservation.

Reserving stops the ingress from serving its other copies, so we only do it
for a copy that has already waited. Reserving at the first refusal would cost
throughput, because at 25G the budget covers a single read stream, so under
uniform random load many heads are refused, and a reserved head blocks its
ingress while its egress is busy elsewhere. As an example,
take an ingress with three 10G read streams (12 units) and a watched 25G head
that needs 10. After 128 cycles the head is reserved and no new 10G stream
starts at that ingress. When two of the 10G streams have ended the head fits,
holds the next free stream, and is granted as soon as its egress comes round
to it.

The reservation is ready (``reserve_ready``) from the cycle after the reserved
copy's request first passes the mask with the reservation in force, which
needs a free read stream and the budget. A request
registered just before the reservation was made was checked only against the
plain rules, and another copy accepted in that cycle may have taken the stream
or budget that the reserved copy needs. From then on the reservation keeps its
stream, budget and request until its grant. When the reserved copy is
accepted, every granted copy of its set and speed goes with it on the reserved
stream. The other copies of the set are ordinary copies of the ingress. They
ask only under the rule for other copies above, and when they ask they can be
accepted without the reserved copy, on a stream that the reservation does not
need. So two ingresses whose reserved egresses are granted crosswise still
make progress. Each takes its other copy alone, which moves both egress
pointers, and the reserved copies follow. If the fast path takes the reserved
egress in the cycle of the accept, the rest of the set waits that cycle,
because taking it would spend the reserved stream and budget on copies other
than the reserved one.

Why the bound holds
~~~~~~~~~~~~~~~~~~~

Take a copy that waits at ingress ``i`` for egress ``e``. Its request is
asserted in every cycle of the wait, so it is one of the candidates of every
watch that ingress ``i`` starts. The pointer moves past each copy it watches
and the copy stays a candidate, so at most ``2P - 1`` other copies are watched
before it, and no new watch starts while one is running. The copy is granted
within ``2P`` rounds of its ingress.

Once reserved, the copy gets the next stream that frees and keeps it, with its
budget, because nothing else at the ingress may take the last stream or the
reserved rate. From the cycle its reservation is ready, its request to ``e``
stands in every cycle. Each normal grant of ``e`` moves the pointer of
``e`` past the ingress it went to, so every other ingress is passed at most
once before ``i``. The one grant that may have been picked before ``i``
asked goes to an ingress that is then passed, so the normal grants to others
number at most ``N - 1``. The fast path takes ``e`` only while its normal grant
has not stood for a cycle, which happens at most once, so ``e`` is granted at
most ``N`` times to others.

For the bound in cycles, let ``X`` be the longest time from a grant to the
release of its stream. A round lasts at most ``RESERVE_AGE`` cycles until the
reservation,
at most ``X`` until a stream frees, and then at most ``N`` transfers at ``e``.
Between two transfers, ``e`` waits while its grant stands at an ingress that
takes other grants first. The accept rotates over at most ``N - 1`` unicast
grants and alternates with multicast, and an ingress that runs out of streams
drops its request, so we take ``2N + 8`` cycles per ingress and at most ``N``
ingresses in turn. This gives ``2P (RESERVE_AGE + X + N (X + N (2N + 8)))``
cycles.
That figure rests on the accept argument, of which only the first step (an
ingress takes a usable grant it may take in the same cycle) is proved. The
counts of rounds and grants are proved on the 4-port build (see `Proofs`_) and
asserted by the bound checker ``tg_arbiter_chk`` in every simulation, together
with a check that an idle, enabled egress takes a transfer within
``N (2N + 8)`` cycles of a standing grant, and with
checks that an ingress with a requesting copy always watches one, that a
watched copy is reserved once it has waited long enough, and that a ready
reservation stays ready until it ends while the speed map holds still.

The CPU egress is served one frame at a time, and only when the CPU egress FIFO
has room for the whole frame, so a slow CPU never holds a crossbar input.

The crossbar has two register stages at the CPU output and one at a line
output, where the editor's output register stands in for the second (see
`Egress`_). Each output is
connected to one input and stream for the length of a transfer and takes only
that stream's beats. Several outputs on one stream is the multicast fan-out.

Claim of the CPU egress
~~~~~~~~~~~~~~~~~~~~~~~

A copy to the CPU competes for a read stream with the other copies of its
ingress, and its grant also waits for room for the whole frame in the CPU
egress FIFO. Without help, a loaded ingress hands every stream that frees to
its line copies while the CPU egress is busy with copies from other ingresses,
and small frames from other ingresses can take the room that a large frame
waits for. A watch would not do here, because a watched CPU copy would stop
the rounds of its ingress for as long as the CPU stalls.

Each ingress therefore counts how long its CPU copy has waited, and a copy
that has waited ``RESERVE_AGE`` cycles is aged. When no claim stands, the
arbiter gives the claim of the CPU egress to one aged ingress, round-robin from
a pointer that moves past each ingress it picks (``cpu_claim_q``). The claim
ends with the copy's grant or when its request drops. While it stands, the CPU
requests of every other ingress are masked, so the room that the CPU frees
goes to the claimed copy. While the claimed frame fits that room, its ingress
keeps a free read stream and 10G of budget for it: other copies ask only while
one more stream is free than the reservation and the claim need together, and
while the budget covers them on top of both. The claim holds nothing while its
frame does not fit, so a CPU that stops reading costs the ingress nothing.

The reservation and the claim of one ingress can both wait for a stream. The
one made first goes first (``cpu_claim_older_q`` is set when the claim starts
with no reservation at its ingress, or once that reservation ends), and one
that already holds its stream keeps it (``reserve_ready``,
``cpu_claim_ready_q``). The 10G rate of a CPU copy and the 25G rate of a
reserved copy together fit the budget of 15, so the second of the two waits
only until the other streams of the ingress end. The accept stage takes the
claimed CPU copy right after the reserved copy. For example, take an ingress
with three 10G streams to line egresses and more line heads waiting, and a CPU
copy behind them. After 128 cycles the CPU copy is aged and, once the claims of
other ingresses ahead of it have ended, claimed. The CPU egress then finishes
its current copy, no other ingress asks for it, and the next stream that frees
at the loaded ingress goes to the CPU copy.

Why the CPU bound holds
~~~~~~~~~~~~~~~~~~~~~~~

The claim pointer moves past each ingress it picks, and an aged copy stays aged
until its grant, so at most ``N - 1`` claims by other ingresses come before its
own. Take a claim and a CPU that keeps ``m_axis_tready`` high. The copy that
holds the CPU egress when the claim starts (or one of the two at most accepted
in the next cycles from requests masked before) is sent within ``X``, and the
CPU egress then holds for four cycles. No other copy is granted there, so the
FIFO only drains, at a beat a cycle with at most one event message between two
frames, and empties within ``2F`` cycles. From then on the claimed frame fits
for good, so the claim holds. Its ingress's streams free within ``X``, and
only a reservation made before the claim can take one of them first, so the
claimed copy holds a stream within ``X``. Its request then passes the mask,
the grant stage picks it (it is the only requester) and the accept takes it
first after any reserved copy, within a few cycles. The pipeline and the
handover of the claim are counted as 24 cycles, which gives ``2X + 2F + 24``
per claim and ``RESERVE_AGE + N (2X + 2F + 24)`` in all.

A reservation made before a claim still gets a stream within ``X``, as the
claim takes at most one stream ahead of it, and the rate it needs fits beside
the claim's, so the bound of the line copies keeps its form and figures. The
count of claims is proved on the 4-port build (see `Proofs`_) and asserted in
every simulation by ``tg_arbiter_chk``, with checks that an aged copy is
claimed at once when no claim stands, that only the claimed ingress is
granted the CPU egress and that a claim holding its stream keeps it. The time
terms rest on the CPU's ``tready`` and on the accept argument above, and are
not proved.

Egress
------

The order is crossbar, egress FIFO, editor, framer. Putting the editor after
the FIFO lets the PTP update use the real departure time.

The egress FIFO holds 512 words, in twelve 128 x 64 register-file macros, so
a frame read from the buffer can wait for a prefill threshold of up to 448
words, or 486 after its egress was raised to 25G. It asserts room while at
least 8 words are free beyond all that can still be in flight, and the round
trip from room to a source and back through the crossbar is at most six
cycles. Bypass beats are not paced by room, because the egress drains at least as fast as the ingress
fills.

The editor removes the original FCS (kept as payload in the append trailer
mode), removes the VLAN tag when the copy's untag bit is set, applies the
one-step transparent clock and appends the trailer. A frame shortened by
untagging is padded back to 60 bytes. The framer generates the FCS over what it
sends, ends the frame with /T/, keeps the average gap at 12 bytes with a
deficit idle count and starts frames in lane 0 or 8.

The editor works in two stages. The first takes the FIFO's head beat, which
falls through from the crossbar when the FIFO is empty, and builds the next
16 bytes of the frame. The word then waits in the editor's output register,
which also records the lanes that hold correctionField or checksum bytes. On
the way out of that register the new values are laid over those lanes, and
the framer runs its CRC and places the FCS in the same cycle. The CRC thus
starts from a register. Before, the FIFO's fall-through, the byte shifter and
the CRC with the lane placement were one path of about 2.7 ns behind the
crossbar's output register.

The editor's output register takes the place of the crossbar's second
register for a line port. A line port's crossbar output leaves its first stage
register through the group select unregistered, and the egress FIFO and the
first half of the editor take it in that cycle. So a word still reaches the
transmit output register in the same cycle as before. The CPU port's crossbar
output keeps both registers. A word with patched lanes stays in the output register until its
new values are ready. The editor takes the next frame's header once the end
word of the current frame has left that register, because the end word may
still be patched from the current frame's state. A frame whose last word
holds only pad or trailer bytes is the exception. That word never holds
patched lanes, so the header goes with it and the correction state is handed
to the next frame in the same cycle. This saves a cycle behind every frame
with such a tail. For example, a 96-byte tagged event message behind a
72-byte message at 25G may start in lane 8 of the word that holds the
previous /T/ only if its old correctionField, which ends in its third beat,
is already held when that word is loaded, and without the saved cycle it
comes one cycle late.

A frame that comes through the bypass launches /S/ at the first strobe at or
after its ingress SOF cycle plus 12 (10G ingress) or 15 (25G ingress). The arbiter sends a
launch notice to the egress in the cycle after a fast-path grant, so the framer
can put out /S/ before the data arrives. Such a frame starts in lane 8, and the
preamble in the upper half of the word buys the eight bytes of time that the
first data word may still need. While a frame is open and its next word has
not arrived, the framer's output register holds /E/ /T/, so a late word ends
the frame as bad rather than putting idles inside it. Every frame read from the
buffer, cut-through or stored, launches once its own prefill threshold or its
end are in the FIFO, so a read that the bypass slows down cannot underrun the
framer. The buffer reader puts the threshold (at most 448 words) on the
frame's header beat, and the editor keeps it while the frame is in its hands.
The reader may raise it on later beats after a speed change, and the egress
then takes the larger figure (see `Speed changes`_).
Such a frame starts in lane 0 when the gap allows, because its first word is
already in the framer.

Transmit settings
~~~~~~~~~~~~~~~~~

A copy leaves with the committed transmit set of the cycle four before the
strobe that takes its /S/. The egress keeps the set of each of the last four
cycles in a short shift register, so the set of that cycle is at hand when the
strobe comes, and the editor keeps it for the frame. ``DEVICE_ID`` rides in the
same register, so a trailer carries the value of that cycle too, whichever
path the copy took. The editor writes it into the trailer when it edits the
frame's end, never when it reads the header. The departure stamp takes
its speed and compensation from the same cycle. The transparent clock's sums
for each candidate departure cycle are formed from compensation and speed
that have passed through four registers, so they agree with it. Its two other
ways to a residence take the set of two cycles back from the egress's history
and register it again. A frame whose /S/ leaves before that pipeline is full
adds the time of the strobe's cycle to a base built from it, and a /S/ that
leaves ahead of its header has its stamp offset from it, both as the set
stood four cycles before the strobe.

The /S/ of a stored copy can leave long after the editor has read the copy's
header, and the editor may reach the end of a short frame before its /S/ has
left. The editor therefore makes every choice that depends on the settings as
late as the frame allows:

* Trailer mode. It decides whether the FCS is dropped, how much padding an
  untagged frame needs and what follows the body. When the end beat arrives
  before the set is known, the editor sends on the words that hold frame
  bytes in every mode, keeps the last 5 to 20 bytes in its residue and waits
  in a state of its own (``EDIT_END``). The set is known in the cycle of the
  /S/ strobe, and the end then goes out as before. It is known sooner once
  the /S/ word waits in the transmit register, because the strobe then comes
  within a cycle at 25G and within four at 10G. If every set the copy may
  still take has the same trailer mode, correction setting and
  ``DEVICE_ID``, the end goes out at once, and at 25G this gives the next
  frame's first word the cycle it needs to start in the gap that the deficit
  idle count allows. For a frame of 64 bytes or more the end is early enough
  for the framer at both speeds and in both lanes.
* PTP correction. The editor captures the old correctionField and checksum
  of every event message, whatever the setting. A word that holds those
  fields waits in the output register until the set is known, and then waits
  for the new values only if the set has correction on. The strobe that takes
  the /S/ settles the set in its own cycle, and the word goes with that
  strobe, because after a lane-0 start at 25G the next strobe may come in the
  following cycle and would otherwise find the framer empty. At 25G a /S/
  that is already in the transmit register leaves in this cycle or the next,
  so the word can go sooner, as soon as the two sets that the copy may take
  both have correction off, or both have it on. In the second case the
  transparent clock already holds the correctionField of the strobe's own
  cycle, so an event message over Ethernet can start in lane 0 with its second
  word going out with the /S/ strobe.
* Launch of a stored copy. Whether it waits for its old values is decided on
  any of the last five sets having correction on, so a late commit that
  turns correction on still finds the values in time at 25G. At 10G the strobe
  can come up to five cycles after the launch, and there is time to finish
  the sum after it.

Both bounds hold only while the port runs the strobe pattern of its committed
speed. After a speed change the PCS may switch pattern at any cycle of the
first gap that ends five or more cycles after the new speed is committed, and
across the switch two strobes can be six cycles apart. We cannot tell from the
committed speed which pattern a waiting /S/ will meet, so from the change until
an /S/ strobe that ends such a gap the editor takes no set early, and ends a
frame or lets its PTP fields go no sooner than the /S/ strobe. A frame read
from the buffer starts in lane 8 in that window, which leaves the framer a
word of margin behind that strobe. The window costs a few bytes of gap at most
and only after a speed change.

A fast-path copy may put out its /S/ before the editor has read its header.
The editor then keeps that strobe's set aside and gives it to the frame when
the header arrives. This record of strobes and frames, and the flags for the
sets a copy may still take, sit in a small module of their own
(``tg_editor_settings``).

A runt whose end waits for its set after one word has gone ahead lets the end
go in the cycle of its /S/ strobe, with the set that the strobe selects. The
framer takes the first word at that strobe and needs the end word no sooner
than at the next one. A runt whose end reaches the editor before any word of it
has gone ahead (at most 20 bytes as the editor receives it, FCS included) needs
its first word in the framer at the strobe itself, and that word already
depends on the trailer mode. For such a runt the editor forms, in every cycle
until its /S/ strobe, the first two words for the set that a strobe in the
next cycle would select, the set of three cycles back. It offers the first
word to the framer and keeps the second behind it. The framer takes an offered
word only at the strobe that takes /S/ and never queues it, so an offer that
is not taken is simply replaced by the one for the next cycle. Once the offer
is taken, the editor sends the second word and goes on with any padding as if
it had sent both. For example, an 18-byte runt whose /S/ waits at 25G while a
``COMMIT`` turns the trailer from off to replacing the FCS is offered its 14
bytes alone in one cycle, and in the next cycle its 14 bytes and the first two
trailer bytes, with the remaining ten behind. Whichever strobe takes /S/ takes
the word of its own set. A stored runt of this size starts in lane 8, because
its /S/ must be loaded while only the offer is in the framer. A runt whose end
waits for its set with fewer than three words sent starts in lane 8 too, since
its third word would reach a lane-0 start too late. ``tx_settings_runt_sweep``
and ``tx_settings_short_runt`` sweep a ``COMMIT`` across the /S/ strobes of
fast-path runts of 18 to 60 bytes at both speeds.

Transparent clock
-----------------

The editor corrects PTPv2 event messages at both speeds. The new
correctionField is the old one plus the residence time, the departure
free-running stamp less the header's stamp, and the departure stamp is the
time of the cycle whose strobe takes /S/ plus the lane-8 offset and the port's
transmit compensation. At 25G the word with correctionField can be loaded in
the cycle after that strobe, so the sum cannot start at /S/. Instead we work
it out ahead for every cycle in which /S/ could leave.

Each port gets, besides the time of its current cycle, the free-running time
of the cycle two ahead (``fr_ahead`` in ``tg_time_t``), which the time
distribution takes one register after its source stage, which leads the ports
by three cycles. From the frame's header on, a
three-stage pipeline in ``tg_ptp_patch`` runs every cycle:

.. list-table::
   :header-rows: 1

   * - stage
     - work, for a departure in cycle t
   * - A (cycle t-2)
     - residence for lane 0 and lane 8: ``fr_ahead`` plus the lane offset and
       compensation, less the header stamp (48-bit adds)
   * - B (cycle t-1)
     - low 48 bits of old correctionField plus residence, with the carry, and
       the residence folded modulo 0xFFFF, both lanes. A whole
       correctionField is written into the result register, for lane 8 when
       the transmit output register holds a lane-8 /S/ and for lane 0
       otherwise.
   * - C (cycle t)
     - lane picked from the /S/ in the output register, high 16 bits
       incremented by the carry, checksum updated

When the strobe takes the frame's /S/ in cycle t, the result of cycle t is
kept, and the patched words can leave from cycle t+1. This needs the old
correctionField by cycle t-2 and the header by cycle t-4. The correctionField
of cycle t is often in the result register already in cycle t, and a word that
holds it may then leave in that cycle (see below).

A UDP checksum changes by the residence modulo 0xFFFF, less one if the
correctionField wraps past 2\ :sup:`64`, because 2\ :sup:`16` is one modulo
0xFFFF. So it depends on the old correctionField only through the carry of the
sum.

Frames read from the buffer meet that condition by construction: with the
correction on, the framer does not start such a frame until the editor holds
its old correctionField, or knows that it has nothing to correct. The parser
knows that once the EtherType, the IPv4 protocol, the UDP port or the PTP
message type rules an event message out, which is after the first word for
most frames, and at the latest after the first four words or the end.

A lane-0 start takes the frame's second payload word with the strobe that
takes /S/, and in an event message over Ethernet that word holds
correctionField bytes (bytes 22 to 33, tagged or not). This is why stage B
writes a whole correctionField into the result register while /S/ has not
left, for the lane of the /S/ in the transmit output register, or for lane 0
when that register holds none. In the cycle whose strobe takes /S/ the
register holds the value for exactly that cycle if its lane is right, which
is always so for lane 0, and for lane 8 when the /S/ word was loaded two or
more cycles before. The editor then lets the word go to the framer in that
cycle. At 25G the strobe that takes a loaded /S/ word comes one or two cycles
after the load, and at 10G up to five, so the value needed is always the one
of the strobe's own cycle. A lane-8 start does not need the value so soon,
since its second payload word is due a strobe later, but a short message then
leaves the editor a cycle sooner and the next frame can start a word earlier.
An assertion compares the register with stage C's result at every such start.
The UDP checksum is in the third payload word or later, so it still comes from
stage C one cycle after /S/.

A frame read from the buffer may start in lane 8 in the cycle in which its
first word passes from the editor into the framer, because that word is only
needed at the next strobe. A lane-0 start needs the first word already in the
framer.

An event message over UDP may also start in lane 8 one cycle sooner than the
rule above, in the cycle in which the editor is due to take its old
correctionField (the beat holding the field's last byte is the next one it
takes). Its /S/ then leaves before stage B can use the old value, so it takes
the late sum described below, as a bypass frame does. That is in time. After a
lane-8 /S/ in cycle ``t`` the third payload word, which holds the checksum,
need not be loaded before ``t+3``, and the fourth, which holds the
correctionField, not before ``t+4``. The editor takes the old values by cycle
``t``, because at a start the framer has room for the two words ahead of them,
and the late sum then has both ready by ``t+3``. In lane 0 the third payload
word can be due in ``t+1``, so a lane-0 start still waits until the old values
are held.

Bypass frames launch on their own cycle, and at 10G their old correctionField
arrives well after /S/. For these the residence of the departure cycle is held
(from the pipeline, from the time of the /S/ cycle when the pipeline is not
full yet, or from the departure stamp when /S/ left less than two cycles after
the editor took the header). The correctionField is then one add. The checksum
needs only the wrap past 2\ :sup:`64`, which is the carry out of the low 48
bits with the high 16 bits all ones, and that carry is found by comparing the
old low 48 bits against 2\ :sup:`48` less the residence, worked out ahead. The
correctionField is ready two cycles after the old field reaches the editor and
no sooner than two after /S/, and the checksum two cycles after the old field
and no sooner than three after /S/. The
word holding either field waits in the editor until then.

Example: a 10G Sync over UDP through the bypass, untagged, /S/ in lane 8 at
both ends. /S/ leaves at cycle 12 at the earliest. The checksum (frame bytes
40 and 41) is in the fourth word of the wire frame, which is loaded for the
third strobe after /S/, which comes no sooner than cycle 24, so the word must be
loaded by cycle 23. The old correctionField (bytes 50 to 57) reaches the
receive pins by cycle 17 at the latest and the editor two cycles later, in
cycle 19 (see `Latency budget`_). The checksum word waits in the editor's
output register from then on, and the patched values are ready two cycles
after the editor took the old ones, so the word is loaded in cycle 21. The
egress unit test keeps a cycle of that margin for itself. It drives bypass
words into the egress three cycles after the receive pins, one more than the
design takes, and end beats up to two cycles later still, at every phase of
the transmit pattern.

At 25G the bypass words come closer to /S/. A 25G strobe pattern never has
three strobes in a row, so after a lane-8 /S/ in cycle ``t`` the second
payload word need not be loaded before cycle ``t+2``, nor the third before
``t+3``. In
the ``ptp_timestamp`` case, run while the editor still sat behind the
crossbar's second register, the header reached the editor at cycle 11 or 12,
the old correctionField of a message over Ethernet at 13 to 15 and over UDP at
16. With the 25G launch at cycle 14 the patched words of a UDP message were one
cycle late at some strobe phases, so the launch is at cycle 15. The editor now
takes every word one cycle earlier, because its output register took the place
of that crossbar register, and the cycles below follow from that. The UDP
checksum is still bound by the three cycles after /S/ of the late sum:

.. list-table::
   :header-rows: 1

   * - event (25G, /S/ in lane 8 at both ends)
     - cycle
   * - /S/ leaves
     - ``t`` = 15 or 16
   * - residence of cycle ``t`` held (from the pipeline or from the time of
       cycle ``t``, the header being there by ``t-2``)
     - ``t+1``
   * - correctionField over Ethernet, untagged (second payload word, due by
       ``t+2``). With /S/ at 15 it comes from the pipeline in ``t+1``. With
       /S/ at 16 the /S/ word was loaded two cycles before, so the value held
       ahead goes with the strobe in ``t``.
     - 16
   * - correctionField over Ethernet, tagged (bytes 26 to 33, in the second
       payload word, due by ``t+2``, and the third, due by ``t+3``). The old
       value is whole only with the third data beat, in cycle 14, so with /S/
       at 15 it takes the late sum (``t+2``) and with /S/ at 16 the value held
       ahead (``t``).
     - 17 with /S/ at 15, 16 with /S/ at 16
   * - UDP checksum (third payload word) ready, two cycles after the old field
       and three after /S/, needed by ``t+3``
     - 18 or 19

These cycles were read from the editor in a simulation of ``ptp_timestamp``,
which sends these messages at every strobe phase. They also follow from the
rules above. The old UDP field reaches the editor by ``t+1`` for /S/ at 15 or
16, so the checksum is ready by ``t+3``, and since a 25G pattern never has
three strobes in a row, the third strobe after /S/ comes at ``t+4`` at the
earliest and the checksum word is due by ``t+3`` at the earliest. A tagged message over
Ethernet with /S/ at 15 has its second payload word ready in the cycle it is
due, and so does the UDP checksum word when the third strobe after /S/ comes
at ``t+4``. The other words have a cycle to spare.

Example: a 64-byte frame through the bypass
-------------------------------------------

The binding case for latency is a 10G ingress with /S/ in lane 8, where the
DA, SA and VLAN tag arrive at cycle 5 at the latest. Take a 64-byte frame to
an idle 10G egress. Cycle 0 is the cycle in which /S/ is at the receive pins.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - cycle
     - what happens
   * - 0
     - /S/, preamble and SFD in lanes 8 to 15 of the receive word
   * - 4 or 5
     - frame bytes 0 to 15 at the pins (10G words are four or five cycles
       apart)
   * - 6
     - first word registered by the receive MAC, key parsed, hashes formed
   * - 8
     - bucket rows read and matched, including one cycle of wait for the other
       port of the pair. The early decision and the fast-path request appear.
   * - 9
     - fast-path grant
   * - 10
     - launch notice reaches the framer
   * - 11
     - /S/ in the transmit output register
   * - 12 to 16
     - /S/ leaves at the first egress strobe at or after cycle 12
   * - 16 or 17
     - the last word, with the FCS, is at the receive pins
   * - 20 or 21
     - /T/ arrives in lane 0 of the next word, which ends the frame with an
       empty end beat. The CRC verdict travels with that beat, so a bad frame
       is stomped on the wire.

Meanwhile every data word takes four cycles from the receive pins to the
transmit output register, and the 10G egress takes them no faster than they
arrive. At 25G the words come only 1.65 cycles apart, and the launch at cycle
15 gives the margin (see `Transparent clock`_).

Latency budget
--------------

The budget below is counted from the RTL for the binding case, a 10G Sync over
UDP/IPv4 with /S/ in lane 8 at both ends, with the trailer and the correction
on. Cycle 0 is the cycle in which /S/ is at the receive pins. A word that is
loaded in cycle ``n`` is written into the transmit output register at the end
of that cycle, so a strobe in cycle ``n+1`` or later can take it.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - cycle
     - step
   * - 4 or 5
     - frame bytes 0 to 15 at the receive pins
   * - 6
     - first word registered by the receive MAC, key parsed, hashes formed
   * - 8
     - bucket read and match, with one cycle of wait for the paired port
   * - 9
     - fast-path grant
   * - 10
     - launch notice reaches the framer
   * - 11
     - /S/ loaded, in lane 8 with the preamble
   * - 12 to 16
     - /S/ leaves at the first strobe at or after cycle 12
   * - 17
     - frame bytes 48 to 63, with the old correctionField, at the receive pins
       at the latest
   * - 18
     - that word leaves the receive MAC's output queue and the bypass passes
       it straight on
   * - 19
     - crossbar first stage. The egress FIFO is empty, so the word falls
       through and the editor takes it and the old values. The word with the
       checksum (bytes 32 to 47) enters the editor's output register.
   * - 20
     - old values held, late sum over the residence of the departure cycle
   * - 21
     - new correctionField and checksum ready. The checksum word is patched on
       its way out and loaded.
   * - 23
     - last cycle in which the checksum word may be loaded, since the third
       strobe after /S/ comes no sooner than cycle 24

The editor keeps the last four bytes it has back until it knows that they are
not the FCS, since an empty end beat makes them the FCS (as in the 64-byte
frame). So a data word enters the editor's output register only in the cycle
in which the editor takes the beat after it. The rule is therefore stated
with the next beat. A data word whose next word is at the receive pins in
cycle ``q`` is loaded in ``q+3`` at the earliest. The end beat leaves the
receive MAC one cycle later than other words, with the FCS verdict, so the word
before an end beat whose /T/ reaches the pins in cycle ``r`` is loaded in
``r+4`` at the earliest. The checksum word of the table waits for bytes 48 to
63 (cycle 17) and then for its patched values, and is loaded in 21. The last
word of a 64-byte frame (bytes 48 to 59 and the FCS) waits for an empty end
beat whose /T/ reaches the pins in cycle 21, is loaded in 25 and must be loaded
by 27. The checksum word and the end word thus have two cycles of margin, and
the egress unit test uses one of them (see `Transparent clock`_).

The first data words come out of the bypass's holding FIFO behind the header,
one a cycle, because they reached the receive side before the grant. They are
bound by the header's cycle, not by the receive pins. The cycles below were
read from the editor in simulations of ``latency_sweep`` (all strobe phases,
/S/ in lane 8 at the egress) and of 40-byte runts at every 25G strobe phase
and both receive lanes. A word is ready to load in the cycle in which the
framer takes it from the editor's output register, and it is due in the cycle
before the strobe that takes it, which is the ``k``-th strobe after /S/ for
data word ``k-1``.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - step
     - 10G
     - 25G
     - 25G runt of 40 bytes
   * - header at the editor
     - 10
     - 11 (10 at some phases)
     - 12 (11 or 13 at some phases)
   * - data word 0 (bytes 0 to 15) ready to load
     - 13
     - 14
     - 15 (16 with the header at 13)
   * - data word 1 ready to load (bound by the next word at the pins)
     - 15 or 16
     - 15 or 16
     - 16 (17)
   * - end word ready to load
     -
     -
     - 17 (18)
   * - /S/ leaves (lane 8)
     - 12 to 16
     - 15 or 16
     - 15 or 16
   * - data word 0 due
     - 15 at the earliest
     - 15 at the earliest
     - 15 at the earliest
   * - data word 1 due
     - 19 at the earliest
     - 17 at the earliest
     - 17 at the earliest
   * - end word due
     -
     -
     - 18 at the earliest

At 10G a /S/ that leaves in cycle 12 finds word 0 missing in its own cycle, so
the transmit output register holds /E/ /T/ for one cycle, and word 0 is loaded
in 13, three cycles before the next strobe can come. At 25G every word here has
at least a cycle to spare, except the runt's word 0 when /S/ leaves at 15 and
the next strobe is at 16. The runt's header reaches the editor a cycle later
than a longer frame's at most phases, so its word 0 is loaded in 15, in the
cycle of the strobe that takes /S/, with no cycle to spare. At a few phases
the header came in 13, always with /S/ at 16, and word 0 then has no cycle to
spare when the next strobe is at 17. Its end word comes from the residue a
cycle after its end beat and has a cycle to spare.
``fault_priority`` sends two 25G runts (40 bytes and the FCS). Both leave at
15, one at a phase with strobes in 15 and 17 and one at the phase with strobes
in 15 and 16, which is the worst one. ``runt_phases_25g`` runs every strobe
phase at four receive phases, and ``runt_rx_phases_25g`` with its three
siblings runs the other 29 receive phases against every transmit phase each
reaches.

10G strobes are four or five cycles apart, so /S/ must be ready by cycle 12 to
leave by cycle 16. At 25G strobes are one or two cycles apart, and the launch
at cycle 15 leaves by cycle 16. The 25G launch waits until cycle 15, not 14,
for the transparent clock (see `Transparent clock`_).

The editor's output register replaces the crossbar's second register instead
of adding a cycle, because some words have no cycle to spare. With the register
added behind both crossbar registers, ``latency_sweep`` and ``ptp_timestamp``
still passed, but in ``fault_priority`` a 40-byte runt with a bad FCS at a
25G egress left as /S/ followed at once by /E/, since its first data word
missed the strobe after /S/.

Example: a multicast frame to idle and busy egresses
----------------------------------------------------

Port 3 runs at 25G and receives a frame for a group whose map is ports 5, 9
and 17 and the CPU. Port 5 is a 25G port and idle, port 9 is a 25G port busy
with another frame, and port 17 is an idle 10G port.

1. The lookup result appears. Only port 5 is of the ingress speed, idle and
   without a queued multicast copy from port 3, so the fast path grants port 5
   and the frame streams to it through the bypass. It leaves port 5 by cycle
   16.
2. The copies to ports 9 and 17 are queued on port 3's multicast queue, with
   residual map {9, 17}. The CPU copy goes to port 3's CPU queue.
3. Port 17 is slower than the ingress, so its copy may cut through from the
   buffer once ``CUT_WORDS`` words are written. Port 17 grants port 3 on the
   normal path and a read stream starts at the 10G rate. A multicast grant set
   holds egresses of one speed, so port 9 would need its own stream.
4. When port 9's current transfer ends, it grants port 3 and a second read
   stream sends the frame from the buffer. The residual map is now empty.
5. The CPU copy is read when the CPU egress FIFO has room for the whole frame.
6. Each page goes back to the free list once every copy still to be served has
   read it.

If the FCS of this frame turns out bad, the copy on port 5, and any copy whose
read stream has already started, are stomped. Copies still queued are dropped
at the queue head, and the CPU copy is dropped, since the CPU only takes whole
good frames.

Time base
---------

The time of day is 48-bit seconds, 32-bit nanoseconds and a 32-bit fraction. A
free-running time uses the same increment and is never stepped, so residence
times stay right across a step. The increment is an integer nanosecond count
plus a 32-bit fractional addend, 3.103030303 ns after reset. The time reaches
every port through three register stages, and the source runs three cycles
ahead, so every port sees the time of its own current cycle.

Control and statistics
----------------------

The AXI4-Lite front end takes one write and one read at a time. Per-port
settings are written to a shadow set and a commit makes them the committed set
for every port in one cycle. Each unit picks up the committed set at its next
frame boundary, the receive side at SOF and the egress side when a frame
departs. Enable and soft reset are not shadowed and act at once.

A table command takes its arguments when ``TBL_CMD`` is written, so software may
write the argument registers again while the command runs. When it completes
we load only the registers that hold what it returns, as below, and every
other argument register keeps taking software writes, also in the completion
cycle. A write that lands in that cycle on a register the command returns is
overwritten by the result, so the register reads as the result once
``TBL_STATUS`` shows done.

.. list-table::
   :header-rows: 1

   * - command and status
     - registers loaded from the result
   * - insert, ``TBL_OK`` or ``TBL_EXISTS``
     - ``TBL_INDEX``
   * - lookup, ``TBL_OK``
     - ``TBL_INDEX`` and the entry
   * - read by index, ``TBL_OK``
     - the entry
   * - VLAN read, ``TBL_OK``
     - ``TBL_MAP_LO``, ``TBL_MAP_HI``, ``TBL_UNTAG_LO``, ``TBL_UNTAG_HI``
   * - any other command or status
     - none

A unicast entry loads ``TBL_VID``, ``TBL_KEY_LO``, ``TBL_KEY_HI`` and
``TBL_PORT``, and a multicast entry loads ``TBL_VID``, ``TBL_KEY_LO`` (the
group) and the map. The static and hit bits of an entry go to ``TBL_STATUS``
only.

Counters are 64 bits, exact and read atomically. Each event is first added to a
narrow accumulator per port and counter (12 bits for frame counts, 26 for byte
counts). A scan walks all 33 x 23 accumulators, one a cycle, and adds each into
its 64-bit word in the counter RAM with a three-stage read-modify-write, so
every accumulator is flushed every 759 cycles. A software read of a low half
forces a flush of that counter into the next slot and returns the sum, so a
read never misses an event. Until the first scan pass has reached a word, the
RAM holds no count and the accumulator alone is the value, which is how the
counters read zero after reset without clearing the RAM.

Stopping a port under traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A stop reaches three places at different times. The queues see the port's
control at once and drop flushed heads, the arbiter sees the registered enable
map a cycle later and grants the port nothing more, and the egress sees the
control at once. Whatever was granted to the egress before the arbiter saw the
stop is still on its way: the copy in transfer, copies chained onto its read
stream, a copy held as the next connection, and a fast-path copy whose header
has not arrived. We let every one of them run to its end into the egress and
drop it there, because cancelling a transfer at its source would need the
source's credits and stream state to be unwound in mid-copy.

The arbiter marks each egress connection that was in place while the egress
was stopped (``stale_q``). The mark stays through a handover to the held next
copy and through chained copies, and it clears only when the egress goes idle.
While it is set the egress takes no next grant and the chain map stays closed
for it, also after the restart, so nothing granted after the restart can land
behind a stale copy. A stale egress is busy, so it takes no normal or
fast-path grant either. The arbiter sends the mark next to the connection
(``arb_egress_stale``), and the egress delays it by one cycle to line it up
with the beats, which leave the crossbar a cycle after the connection selects
them at a line port.

The egress drops every beat that arrives while it is stopped or marked stale.
It counts copies rather than beats. A counter holds the copies whose header
has entered the egress FIFO and whose /S/ has not been taken at a strobe. In
the first cycle of a stop the FIFO, editor and framer are flushed and that
count goes to ``CNT_DROP_STOPPED`` in one event, and every header dropped later
adds one. A bypass copy can put out its /S/ before its header arrives, so the
counter may go below zero, and the first dropped header then settles it
instead of counting.

A frame that is open on the wire when the framer is flushed gets an /E/ /T/
word at the next strobe. The framer counts a frame only once the strobe takes
the word that holds its /T/, so a frame whose end word was loaded but not yet
taken is cut and counted as stomped rather than counted twice. The stomped
count goes out in the cycle after the flush, because a strobe in the flush
cycle can take the /T/ of one frame and the /S/ of the next.

For example, egress 5 runs at 10G and sends copy A from ingress 1. Copy B from
ingress 2 is held as the next connection, and two copies sit in the FIFO.
Port 5 is disabled with write cycle 100, so the egress is flushed in cycle 102
while A is on the wire. A leaves with /E/ /T/ at the next strobe and counts as
stomped, and ``CNT_DROP_STOPPED`` of port 5 goes up by 2. The arbiter sees the
stop in cycle 103 and marks the connection. The port is enabled again before
A's last beats have crossed. They are dropped, the connection passes to B
still marked, and B's header is dropped and counted as it arrives. When B's
end beat has entered the crossbar the egress goes idle, the mark clears, and
the next grant to port 5 is a copy queued after the restart.

As an ingress, the writer marks a frame that sees its port stopped between its
header and its end beat. Such a frame is bad, and the receive MAC counts it as
a code error. The writer queues none of its copies and counts no VLAN drop for
it, also when the port has restarted by its decision. Without the mark, a frame
cut before its tag arrived would be decided as untagged, in the port's own
VLAN, and a frame of a VLAN the port is not in would count twice. A frame whose
end beat reached the writer before the stop but that is decided while the port
is stopped still counts its VLAN drop. Its copies are queued as usual, and
because every frame of the port carries the flush mark while it is stopped, the
queues drop each of them at its head and count it in ``CNT_DROP_DISABLED``. So
such copies reach the counter by the same path as those queued before the stop,
and a copy already launched on the fast path is never queued and never counted.

The receive MAC judges a stop at the pins, a few cycles ahead of the beats that
reach the writer. A 64-byte frame at 25G can have its /T/ at the pins before
the stop and its end beat still on the way when it is decided. So when the
writer sees the stop before the frame's end beat, it holds the enqueue until
that beat comes. A bad end beat (the receive MAC cut the frame) queues nothing,
and a good one queues the copies as above and counts its VLAN drop, because
the frame was received before the stop. A frame that asked for the fast path
is not held, because its bypass copies wait for the decision, and it queues
nothing once the writer has seen the stop before its end beat. The exception
is a final result that comes in the cycle of the fast ask. Its enqueue follows
a cycle later, once the grant shows which copies were launched, and is judged
by the stop state of the decision cycle, which the writer's stop mark still
holds then because a fast ask needs the port running. So the copies decided
before the stop are queued and counted at the heads.

A flushed queue head goes one copy a cycle and counts each copy in
``CNT_DROP_DISABLED``, also when its frame has ended bad, since a frame queued
before the stop may then be cut by it.

The CPU egress has no framer to flush. Its FIFO drops a frame at the header
beat that arrives while the port is stopped, and rolls back the frame it was
writing at the first data beat after the stop. Either drop sends one pulse to
``CNT_DROP_STOPPED`` of the CPU port, and the frame's later beats find no open
frame and are neither written nor counted.

The inject path drops the frame that a stop or soft reset of the CPU port
cuts. A frame whose header waits for buffer room is dropped before anything
of it reaches the buffer manager, and a frame that is sending data is ended
there with an error beat. Either way ``INJECT_DROPS`` counts it once, and the
rest of its beats are taken and discarded up to tlast once the port runs
again. ``tready`` stays low while the port is stopped, so nothing is taken in
the meantime.

``PORT_STATUS.busy`` is counted, not timed. Every buffer manager keeps, per
egress, the number of copies in the VOQ and in the multicast queue that were
queued before that egress last restarted. While the egress is stopped the
counts simply follow the queues, and once it runs they fall as those copies
reach the head and are dropped. The queues are FIFOs, so the counted copies are
always the oldest ones for that egress. The frames that the port itself
received before the stop carry a flush mark and sit at the front of its own
queues, so a look at its heads tells whether any is left. Each buffer manager
registers its map of ports with such copies, the top ORs the 33 maps into a
register, and the register file reads busy from it, or 1 while the port is
stopped.

Reset
-----

There is one reset input, asynchronous and active low, released through the
block's reset synchronizer. The synchronizer's first register is at the top of
``tg_switch`` and its second is in each unit, which then drives the unit's own
reset tree, so that tree starts at a register inside the unit's layout and is
timed there. The cost is that the first register's settling time is shortened
by the wire from the top to the units. Registers at the top have a second
stage of their own, and every second stage releases in the same cycle
(``tg_reset_chk``). RAM contents are not reset. After reset an init
engine clears the table copies, writes the default VLAN and builds the free
lists. Until it finishes, receive ports drop frames, the CPU stream input holds
``tready`` low and table commands report busy, while registers work from the
first cycle.

Verification
------------

The top-level testbench drives PCS models whose strobes come from one pattern
generator per speed, plus models of the CPU stream and the register bus. A
transaction-level model in Python, fed with frames built by scapy, gives each
egress frame's bytes and, where the interface specification fixes it, its
departure cycle. Egress captures are checked with tshark and every FCS with
zlib's CRC-32. The units that are hardest to reach from the top have their own
testbenches under ``dv/unit``. The make targets are described in the README.

Proofs
~~~~~~

The proofs run on the 4-port build with 8 pages per port (``make formal``, with
SymbiYosys). There are two harnesses. The switch harness
``dv/formal/tg_formal_top.sv`` holds the buffer managers of the sending ports,
the arbiter, the crossbar and the four egress FIFOs, all from ``rtl/``. Around them sit a source per sending ingress, which plays the receive
stream and the forwarding result from free inputs, and a sink per egress, which
drains the egress FIFO the way the editor and framer do. The source writes a
4-bit sequence number into the low data bits of every beat of a frame, so that
the checks at the crossbar outputs can tell each copy's frame. The harness's
crossbar keeps its second register at every output, where the switch has it in
each line port's editor, so a beat reaches a harness FIFO one cycle later than
it reaches the switch's. The arbiter harness ``dv/formal/tg_formal_arb_top.sv``
holds the arbiter alone, with free requests, releases and egress state, which
is small enough for proofs without a depth limit.

The switch harness is read into six models by parameters. The plain model
holds every setting at its reset value. The stored model sets every port to
25G and store-and-forward (``ALL_25G``, ``ALL_STORE_AND_FORWARD``). The speed
model lets each port's speed be committed at any cycle (``FREE_SPEED``), and
the marks model tells two frames of ingress 0 apart by marks instead of
sequence numbers (``MARKS``), for the order attempt below. The buffered model
is the narrowest. It sends one frame from port 0 for egress 1 with every port
at 10G and in cut-through mode, and its egresses are never idle to the fast
path, so that the copy is read from the buffer and cut through on its
prefill (see `Depth and reach`_). The swept model is the plain model in which
no frame starts before the free-list sweep of its buffer manager has ended
(``START_AFTER_SWEEP``). This is what the switch does, because its receive
MACs take no word before ``init_done``, which waits for every buffer
manager's sweep. The plain model lets frames arrive during the sweep as
well, and its tasks keep covering them.

Each property is written twice. The harness form is a set of immediate
assertions with the ghost state it needs, because the proof flow reads no
temporal operator. The concurrent form sits in a checker in ``rtl/chk``,
listed in ``rtl/tg_chk.f``, and runs wherever that list is read: lint, the
unit tests of the buffer manager and the framer, and every top-level case of
the 4, 8 and 32-port builds, four-state runs included. A case fails when any
assertion fires. In simulation a frame is told apart by the record that its
ingress sent it for, instead of a sequence number in its data.

The transfer checker files each frame of an ingress where the buffer manager
names it. An admitted frame goes under its first page, which the buffer
manager keeps off the free list until the end beat of the frame's last copy
has left, so the 64 records of an ingress hold every stored frame however long
one of its copies waits (a copy to the CPU waits for as long as the CPU does
not read). A frame that is not admitted has no page and can leave only through
the bypass, whose end beat follows the frame's own end within a few cycles, so
a ring of four more records holds those. A ring in arrival order would not do,
because any number of later frames can pass one waiting copy. The checker reads
the writer's admission and free-list head in the header cycle to pick the
record. ``a_record_free`` fails when a record is written while a copy read
from the buffer still reads it, from its header to its end beat, so a bound
that is too small fails by name, and a waiting copy of a frame that was
written over fails ``a_header_known``. A bypass copy is left out of that rule.
It reads no page, and when its frame is cut for being oversize the page can be
freed and taken by the next frame of the ingress a cycle after the cut, while
the copy's end beat is still on its way. Its frame has ended by then, so the
egress finishes the copy on the figures it kept from the record.

A header beat at an egress is traced back to its record through the
crossbar input that sent it, one cycle earlier for a line egress and two for
the CPU egress. A read stream names the frame it reads (its first page), and a
bypass unit sends the frame whose header it took, so the checker notes the
record of each bypass unit's frame. The header's stamp must still match the
record. We do not look frames up by their stamp alone, because the time base
may be set to an increment of zero, and then every frame of an ingress carries
the same stamp.

The same checker holds the raised prefill of `Speed changes`_ against the
raised rows of *Tugtupite-LLS interface specification* (section *Launch rule
and latency*), worked out from the frame's MTU and speed as taken in its header
cycle. It notes for every read stream whether each of its egresses was at 10G
in the six cycles up to its grant, and gives every copy written into a line
egress FIFO its raised figure when that was so. When such a copy starts while
its egress is committed to 25G, ``a_stored_start_raised`` asks for that many
words in the FIFO or its end. The ingress counts as 25G only when the frame
came in at 25G or the port has been at 25G from six cycles before the grant
on, because a chained copy takes the ingress speed of its own start. So a
speed that the arbiter or the reader takes a few cycles late never fails the
check but can weaken it. The egress's guard of 16 cycles and its wait for a new beat are
not mirrored, because they are only one way to meet the rule.

.. list-table::
   :header-rows: 1
   :widths: 26 26 20 28

   * - property
     - harness assertions
     - proof
     - checker in simulation
   * - every page returns to the free list exactly once and none leaks
     - ``pages_*`` (``tg_formal_pages``, bound in each buffer manager)
     - bounded, depth 26, after two attempts without a depth limit, and
       depth 27 in the swept model, which reaches a handover's release
     - ``tg_page_life_chk`` (``a_page_pop_free``, ``a_page_writer_push_owned``,
       ``a_page_queues_push_owned``, ``a_page_push_once``,
       ``a_page_push_not_popped``, ``a_page_counted``,
       ``a_page_none_leak``, and for the strengthening
       ``a_page_free_window``, ``a_page_free_once``, ``a_page_free_or_owned``,
       ``a_page_writer_frame_owned``, ``a_page_queue_walk_owned``,
       ``a_page_referenced_owned``, ``a_page_count_range``,
       ``a_page_before_init``)
   * - no egress takes two sources in a cycle
     - ``exclusive_*`` (``tg_formal_exclusive``, bound in the arbiter)
     - proved, arbiter alone
     - ``tg_transfer_chk`` (``a_one_grant_per_egress``,
       ``a_grant_free_egress``)
   * - every granted frame leaves whole
     - ``whole_*``
     - bounded, depth 22, depth 27 in the swept model, which reaches a
       handover's release, and depth 32 with every port at 25G and in
       store-and-forward mode, which covers a handover
     - ``tg_transfer_chk`` (``a_header_starts_transfer`` to
       ``a_transfer_ends``)
   * - order holds per ingress, egress and class
     - ``order_per_class``, and ``marked_order`` in the marks model
     - bounded, depth 24, after two attempts without a depth limit, and
       depth 30 in the swept model (``order_swept`` and
       ``order_swept_late``), which covers a handover
     - ``tg_transfer_chk`` (``a_order_per_class``) at the egress and
       ``tg_ibm_chk`` (``a_order``) at each copy's start
   * - a cut-through frame never underruns its egress
     - ``underrun_cut_through`` and ``underrun_rows_kept``
     - bounded, depth 22, which holds fast-path copies only, depth 24
       with speed committed at any cycle (``underrun_speed``) and depth 27
       in the swept model (``underrun_swept``). Copies cut
       through from the buffer on their prefill are bounded to depth 58 in
       the buffered model (``underrun_buffered_early`` and
       ``underrun_buffered``).
     - ``tg_underrun_chk`` (``a_frame_never_underruns``)
   * - a queue head is granted within the bound of rounds in the interface
       specification
     - ``round_*`` (``tg_formal_rounds``, bound in the arbiter)
     - both shares proved by induction on the arbiter alone
     - ``tg_arbiter_chk`` (``a_round_bound``, ``a_egress_bound``,
       ``a_grant_taken_in_time``, and
       ``a_ready_kept`` for what the egress share rests on)

A page is owned from the pop that takes it off the free list to the push that
returns it. A pop must find the page free and a push must find it owned, so a
page can neither be handed out twice nor returned twice, and the free count
plus the owned pages always make 8. For induction we also assert what makes
this hold from any reachable state: the free list's slots from its head to its
count name exactly the pages that are not owned, each once, and its tail lies
count slots past its head. The writer's current frame, every frame with a
reference or waiting for its pages to be freed, and the page under the
queues' free walk are owned. An ingress is quiet when no frame is being
received or waits for its decision, it holds no stream and requests nothing. A
leak is an owned page after 8 quiet cycles in the harness. The simulations wait
4 x PAGES + 16 quiet cycles instead, because a soft reset or a disabled egress
flushes the queues one head at a time without a request, which the harness
never does.

An egress is owned from its grant until the owning stream is released. A grant
of an owned egress, or two grants of one egress in a cycle, fails. The checker
is bound into the arbiter, so it runs in both harnesses, and it also asserts
what makes the property inductive: the owner is the egress's connection in the
arbiter, an owned egress is busy there and its stream is busy at its ingress,
and each egress's registered round-robin grant names at most one ingress. PDR
proves all of these together.

At each egress a transfer must start with a header beat, and every later beat
must come from the same ingress and frame until an end beat, after exactly as
many data words as the ingress received. Order is checked at each header beat.
The frame's sequence number must be newer than that of the last frame of the
same ingress and class at that egress.

The sink launches a fast-path copy at the first strobe at or after its SOF
cycle plus L_launch, as the framer does, and any other copy once its end, or
its prefill count of data words behind the header, is in the FIFO. After a
rise of the committed speed it asks for 448 words for 16 cycles, where the
egress asks for 488 and then waits for a beat, so the sink never launches
later than the egress. It then
takes the header at the launch strobe and a word at each later strobe. A strobe
that finds the FIFO empty inside a copy launched before its end is an underrun.
In simulation the same property is the framer's: inside a frame, every strobe
must find a word loaded. ``underrun_rows_kept`` asserts that no egress FIFO
holds more words in its RAM than the RAM model keeps rows, so a longer proof
can't read a word the model has overwritten.

In the speed model the committed speed of every port is a free input in each
cycle after reset, except that the committed set changes at most once in 6
cycles. A change takes a shadow write and a ``COMMIT``, and the register bus
takes one write at a time, each finished two cycles after its write cycle. The
buffer managers take the committed speed as their setting and the arbiter as
its speed map, registered once as in the switch. The PCS patterns
change only between frames. The receive pattern takes the committed speed at
once, so that every frame arrives at the speed that its buffer manager takes at
the header. The transmit pattern takes the speed committed five cycles before
(``TX_PATTERN_LAG`` of 4), which is the pattern change at ``w + 7`` of a
``COMMIT`` with write cycle ``w``. Before the framer held such copies,
``underrun_speed`` failed at step 15. A 10G frame's fast-path copy was granted
in step 6, a ``COMMIT`` raised its egress to 25G in the committed set of the
same step, and the egress's pattern turned to 25G in step 11, while it was
still between frames. The copy launched in step 11, at its SOF plus 12, and
the third 25G strobe after it found the egress FIFO empty. With the hold of
*Speed changes* the harness's sink holds the copy as the framer does, and the
task is bounded to depth 24. It runs ``bmc3`` with CaDiCaL as its SAT solver
(``bmc3 -c``). With ABC's default solver the same task took 501 seconds of
CPU time to depth 22 and ran past the CPU limit at step 23, while with
CaDiCaL it takes 258 seconds to depth 24, both at a load of about 35.

The round bound is checked on the arbiter alone against the watch and
reservation that the arbiter keeps per ingress. A copy waits from the cycle
after the arbiter first sees its request, with both ports enabled, until its
normal grant, or until the request drops. While it waits its ingress starts at
most 2 x 4 watches (rounds), and from the first cycle its reservation is ready
until its grant, its egress is granted to other ingresses at most 5 times, the
fast path included. The first half is proved by induction with one more
assertion, that the watches counted plus the distance from the ingress's slot
pointer to the copy's own slot stay below 8 until the copy is watched. Every
watch of another slot moves the pointer at least one slot nearer, which is why
this holds.

The second half is proved by induction with the ``round_egress_state_*``
assertions, which follow the argument of `Why the bound holds`_. A ready
reservation keeps its stream, budget and request until its grant, so the
waiting ingress asks in the grant stage from the reservation's second cycle,
and from its third the fast path cannot take the egress. While the egress is
free, its registered pick lies between its pointer and the waiting ingress.
The sum of the passes counted, a grant of the egress to another ingress now
visible, one for a fast grant that can still come, and the distance from the
egress pointer to the waiting ingress never exceeds 5. In the first ready
cycle the distance is counted as 4, because the grant standing then was
picked before the copy asked. The induction also uses the exclusive-egress
assertions and the read budget's bookkeeping (the rate of an ingress is the
sum of the rates of its busy streams). The proof runs to depth 4. Since the
claim of the CPU egress can hold a stream and budget beside a reservation, the
induction also uses the ``round_egress_state_claim_*`` assertions: one ingress
at most holds the claim, and where the claimed copy and the reservation of one
ingress both hold their stream, the free read streams and the budget cover
the two.

The claim share of the CPU bound is proved the same way on the arbiter alone
(task ``round_cpu``). While an aged CPU copy waits unclaimed, other ingresses
claim the CPU egress at most 4 times. The induction uses one more assertion,
that the claims counted plus the distance from the claim pointer to the copy's
ingress stay below 5, and it runs to depth 4. The reach task ``reach_claims``
shows an aged copy that waits while two other ingresses claim.

The counts alone do not exclude a wait in which nothing moves. Pointers move
only on an accept, so a grant that its ingress never takes idles the egress
for good while both counts stay at zero. The same task therefore also proves
``round_egress_state_accept``: an ingress that holds a grant of an idle,
enabled egress for a copy it may take accepts in that cycle, unless the fast
path takes the ingress or one of its granted egresses. On a copy of the accept
stage that takes a reserved multicast set only whole, the induction fails on
this assertion, and the bound checker's ``a_grant_taken_in_time`` (an idle,
enabled egress holds a grant for at most ``N (2N + 8)`` cycles without a
commit) fires in the arbiter unit test ``reserved_sets_crossed_0``.

The proofs of the egress share found two faults, which the arbiter no longer
has. The ready flag
was once set by any registered request of the reserved copy, including one
masked the cycle before the reservation took hold, when another copy of the
ingress could be accepted in the same cycle and take the budget. The
counterexample had a reservation ready for one cycle and its egress granted to
other ingresses 6 times. And where the fast path took the reserved egress in
the cycle that the reserved multicast set was accepted, the rest of the set
was accepted on its own and spent the reserved stream and budget. The first
was a failure of the earlier bounded check at step 29. The second was found as
a failure of the induction step and was not reached by a bounded check of the
earlier arbiter within 21 steps. The arbiter's unit test now compares the
ready flag with its model in every cycle, which fails on the first fault, and
its ``reserve_race_multicast`` test sets up the second and fails on it.

The arbiter harness takes two rules of the buffer managers for granted
(``tg_formal_arb_env``): a stream is never released in the cycle of its grant,
and a fast request names only line ports other than its own. The switch
harness asserts the same rules of the real buffer managers in the ``env``
task, so the arbiter proofs hold for the switch as far as that task reaches.
A buffer manager whose grant finds its queue head gone releases the empty
stream two cycles after the grant at the earliest (see `Chained reads`_).

Attempts without a depth limit
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Page life and order were each given two attempts at a proof without a depth
limit on the switch harness. Neither succeeded, so both stay bounded. The
attempts sit in ``dv/formal/tg_switch_induction.sby``, and
``python3 -B dv/formal/run_formal.py pages_pdr`` (or ``order_pdr``,
``pages_induction``, ``order_induction``) reruns one. ``make formal`` leaves
them out.

The first attempt gave ABC's PDR the property's own assertions, on the plain
model. We stopped each run after 15 minutes of wall time on the shared machine
(a load of about 22). For page life PDR had reached frame 8, for order frame 7,
and neither had converged. The order assertion as written can't be inductive
anyway, because the 4-bit sequence number wraps after 16 frames. A state in
which an egress last saw frame 3 of an ingress and the next frame there is
frame 3 of the following round is as good as any other to the solver.

The second attempt for page life was k-induction (Yosys-SMTBMC with Yices) with
the strengthening above. At a depth of 10 the base case passed and the
induction step was still running after 25 minutes, so we took it to depth 2,
where each counterexample to induction comes in a few minutes, and read the
counterexamples. The first began with the free list still in its start-up
sweep while frames held pages, which ``pages_before_init`` and
``pages_count_range`` now rule out. In the second, the writer's walk, which
frees the pages behind a frame that nothing has queued, returned a page that
was the first page of another frame still holding four references, and drops
and stream ends took the reference counts of three frames below zero.
Ruling these out needs invariants over the page links (every owned page lies
on the chain of exactly one frame) and over the queues' linked lists and the
read streams (every frame that a queue entry or a stream names is owned, and
its reference count equals the copies of it still to read). Those were not
written.

The second attempt for order replaced the sequence numbers by two marks (the
marks model). The source marks one frame of ingress 0 and, optionally, one
later frame, and ``marked_order`` fails when the first marked frame reaches an
egress after the second has reached it in the same class. This holds however
many frames pass, so it can be inductive. It holds to depth 24 in a bounded
run. k-induction at depth 2 failed at once on a state in which egress 3 had
seen the second mark while the source had marked nothing, and a word carrying
the first mark was on its way. Ruling that out needs the marks of every word
held anywhere (buffer banks, bypass holding FIFO, crossbar registers, egress
FIFOs) tied to the source's choice, which was not written either.

Abstractions
^^^^^^^^^^^^

Every abstraction of the harnesses is listed here. Anything not named is the
design as it is.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - part
     - abstraction
   * - receive stream
     - A frame is a header beat and 1 to MTU / 16 data beats, each data beat
       on a cycle of the ingress valid pattern. A header follows at least one
       pattern cycle after the previous frame's end. The byte count, error flag
       and start of the next frame are chosen freely. A frame under 64 bytes
       carries the error flag, as the receive MAC marks runts. The header comes
       1 to 3 cycles after the SOF cycle it carries and the first data word by
       cycle 5. In the swept model a header comes only once the free-list sweep
       of its buffer manager has ended.
   * - lookup result
     - The first result of a frame comes 7 or 8 cycles after its SOF and after
       its first data word, as the top-level runs show. At 25G it is final. At
       10G it is the early decision unless the frame has been parsed, and the
       final one comes 2 or 3 cycles after the parser is done, at the third
       data word or the end. Port maps, class, drop and the other fields are
       free, except that the class of the two results agrees, the map never
       names the ingress itself or the CPU port, and a dropped frame has an
       empty map.
   * - PCS strobe patterns
     - Each port runs the pattern of the testbench's PCS models, 8 valid
       cycles in 33 at 10G and 20 in 33 at 25G, from a free phase
       (``tg_formal_pattern``, shared by source and sink). Receive and
       transmit phases are free and independent. A pattern changes speed only
       between frames.
   * - settings
     - Speed, cut-through mode and MTU (64 to 9,216) of each port and
       ``CUT_WORDS`` (1 or more) are free at reset and then held, except the
       speed in the speed model, as described above. Every port is enabled
       and out of soft reset. The tasks of ``tg_switch_stored.sby``
       set every port to 25G and store-and-forward (``ALL_25G`` and
       ``ALL_STORE_AND_FORWARD``), so that every copy is read from the buffer.
       This makes the end of a stored copy cheap enough to reach. The
       buffered model sets every port to 10G and cut-through mode
       (``ALL_10G``, ``ALL_CUT_THROUGH``), an MTU of at most 160 bytes
       (``MTU_LIMIT``) and every receive pattern to phase 0
       (``FIXED_RX_PHASE``), and no egress ever looks idle to the fast path
       (``EGRESS_NEVER_IDLE``). A busy egress refuses only the fast path, so
       this leaves every copy to the buffer.
   * - sending ingresses
     - Only ports 0 and 1 receive frames (``ACTIVE_PORTS``), and only they
       have a source and a buffer manager. Ports 2 and 3 take part as egresses
       only, and their crossbar inputs and requests are tied to zero, which is
       what a buffer manager drives while it receives nothing. Two sources
       are enough for every property, because each compares the copies of one
       ingress, or two ingresses meeting at one egress. In the buffered model
       only port 0 sends, and only one frame (``FRAME_LIMIT``), whose results
       name only egress 1 (``EGRESS_PORTS``). Ports 2 and 3 have no sink
       there.
   * - CPU port
     - The CPU ingress sends nothing, and the CPU egress is disabled, so no
       copy goes to it.
   * - editor and framer
     - Replaced by the sink above, which takes one word a strobe and no
       header or trailer bytes.
   * - crossbar
     - Keeps its second register at every output (``LINE_OUT_REGISTER`` at
       its default), where the switch has it as the editor's output register.
       A beat reaches a harness FIFO one cycle later than the switch's, and
       the sink takes it from the FIFO without the editor's register.
   * - frame data
     - Only the 4 low data bits of a word are kept, in the sequence number,
       and every other data bit is written as zero. In the marks model the
       two top bits of the sequence number carry the marks instead. The RAM models in
       ``dv/formal/ram`` store the sideband and those 4 bits of a data word
       and read zero for the rest, which is exactly what the buffer and egress
       FIFO RAMs would return, because no property reads a word that was not
       written. A RAM narrower than a data word, such as the buffer manager's
       frame information, keeps every bit.
   * - RAM depth
     - A RAM deeper than 32 rows keeps 32 rows, addressed modulo 32. In the
       4-port build that is only the egress FIFO, whose addresses step by one
       from zero, so this is exact while the FIFO's RAM holds at most 32
       words, which every underrun task asserts, and in every proof up to 32
       steps deep.
   * - arbiter harness
     - Requests, fast requests, releases, egress idle and CPU room are free,
       except for the two rules of ``tg_formal_arb_env`` above.

Depth and reach
^^^^^^^^^^^^^^^

The proofs on the arbiter alone are unbounded. The proofs on the switch
harness are bounded, run with ABC's ``bmc3``, because the attempts above
found no proof without a depth limit. No switch task of ``make formal`` runs
past 32 steps, the rows that the RAM models keep, except those of the
buffered model, which run to 58. That is still exact, because its one frame
never puts more than 11 words in an egress FIFO, and the underrun tasks assert
it (``underrun_rows_kept``).

Reset takes the first two cycles and the free-list sweep eight more. The
harness raises the units' reset pins after the first cycle, so their own reset
stages release them in cycle 2 together with the harness. A copy on
the fast path reaches its egress FIFO about ten cycles after its header, and a
stored one, which waits for admission after the sweep, its final decision, the
arbiter's three stages and the read, some 24 cycles after reset. The reach
tasks below place these cases. A depth that passes a reach step covers that
case, with every other behaviour of the harness up to the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - task
     - depth
     - why that depth
   * - ``pages``
     - 26
     - past an ingress going quiet after using pages (step 23) and the first
       copy read from the buffer (step 24), so pages are taken, returned after
       a read and checked for a leak
   * - ``whole``
     - 22
     - past the end of a cut-through copy (step 15) and a second frame at one
       egress (step 21). The first copy read from the buffer comes at step
       24, which is left to ``whole_stored``.
   * - ``whole_stored``
     - 32
     - past the end of the first copy read from the buffer (step 30 with
       these settings) and a handover (step 28), and the most that the RAM
       models allow
   * - ``order``
     - 24
     - past the second frame of one ingress and class at one egress (step 21)
   * - ``underrun``
     - 22
     - past the end of a cut-through copy (step 15). A copy read from the
       buffer is never launched before its end within 32 steps, as explained
       below.
   * - ``env``
     - 26
     - past the first copy read from the buffer (step 24), whose stream is
       released after a read
   * - ``underrun_buffered_early``, ``underrun_buffered``
     - 45, 58
     - steps 0 to 44 and 45 to 57, past a launch of a copy cut through from
       the buffer on its prefill (step 51) and the strobe after it
   * - ``underrun_speed``
     - 24
     - past the end of a cut-through copy (step 15) and the step of the
       counterexample that a speed change between a fast grant and its launch
       gave before the hold (step 15)
   * - ``pages_swept``, ``whole_swept``, ``order_swept``,
       ``underrun_swept``
     - 27
     - past the release of a handover (step 26 in the swept model)
   * - ``order_swept_late``
     - 30
     - steps 27 to 29, past the header of the copy behind a handover
       (step 29)

The depths do not reach every state that the properties are about. Three of
them matter most.

* The longest frame of the 8-page build is 2,032 bytes, 127 data words behind
  its header on all 8 pages, and takes about 210 cycles to arrive at 25G. No
  admitted frame even takes a second page within 32 steps. A frame is
  admitted from step 10, when the free-list sweep ends, and its sixteenth data
  word, the first on a second page, comes at step 36 at the earliest. So the
  page links, the walk of the queues over a freed frame's pages, the
  writer's freeing of pages behind it and a sole stream's freeing of the pages
  it has read are never exercised by ``pages``.
  They are left to the simulations, where ``tg_page_life_chk`` holds the same
  assertions.
* A full buffer is reached in the sense that matters for admission. With an
  MTU of 1,777 to 2,032 bytes a frame needs all 8 pages, so a frame that
  arrives while an earlier one holds a page is refused (``reach_full``, step
  15). A buffer whose 8 pages are all written is not reached, for the reason
  above.
* A handover of an egress to a grant held behind its ending copy comes at
  step 28 in the stored model (``reach_handover_stored``), where every copy
  is read from the buffer and so may be handed over. So ``whole_stored``, at
  depth 32, covers a handover. Page life and order in the stored model were
  tried as well, but ``pages`` there took 153 seconds of CPU time for step 24
  alone, about twice the step before, so depth 29 was out of reach of the CPU
  limit. The plain model reaches a handover at step 26
  (``reach_handover_switch``), past the depths of ``whole``, ``order``,
  ``pages`` and ``underrun``, which therefore see none. The swept model
  reaches one at step 26 too (``reach_handover_swept``), and its four tasks
  run to depth 27, so page
  life, whole frames, order and underrun hold in runs up to the release that
  hands the egress over, and through the grant held behind the ending copy.
  What follows the release lies past depth 27, because the crossbar takes two
  cycles. The ending copy's end beat, which enters the crossbar in the cycle
  of the release, reaches the egress checks at step 28, and the next copy's
  header at step 29 (worked out from the crossbar's two stages, not read
  from a trace). ``order_swept_late`` checks order in steps 27 to 29
  alone (``bmc3 -S 27``), as the buffered model's tasks do, so order is
  bounded to depth 30 there and covers the header behind a handover.
  ``whole_swept`` and ``pages_swept`` do not check these beats. A run of
  the ``whole_*`` assertions over steps 27 to 29 in the same way passed once,
  but in 887 seconds of CPU time, too close to the CPU limit to be a task of
  ``make formal``.
  Frames in the swept model start at step 10 at the earliest, so the steps
  that the plain model spends on frames that arrive during the sweep go to
  later frames instead, and depth 27 fits the CPU limit with CaDiCaL.
  Both copies of a handover are read from the buffer, because only a read
  stream gives the ending notice, and neither launches before its end within
  27 steps (see below), so ``underrun_swept`` checks no cut-through copy
  behind a handover. The buffered model below sends one frame and
  sees no handover. The arbiter alone
  reaches a handover at step 7, where exclusive egress and the round bound
  are proved without a depth limit.

The plain and speed models see no copy read from the buffer that launches
before its end. Such a copy launches on its prefill count only when the frame
is longer than that count, which the reader sets from the ingress MTU. For 25G
to 25G the count is three quarters of the MTU in words plus 8, so the frame
must be over 32 words and takes over 50 cycles to arrive. From 10G to 10G the
count is at least 9 words (at an MTU of 129 to 160 bytes), and the shortest
frame that launches on it has 10 data words, which take about 37 cycles at
10G after the sweep and the header. With the read, the crossbar and the wait
for an egress strobe, the launch comes around step 50 (``reach_buffered``
finds one at step 51). Every cut-through copy that ``underrun`` and
``underrun_speed`` see is therefore on the fast path.

The buffered model covers the prefill launch. It keeps only what such a copy
needs: one frame from port 0 for egress 1, every port at 10G and in
cut-through mode, an MTU of at most 160 bytes, the receive pattern from phase
0 and egresses that are never idle to the fast path. The transmit phase, the
frame's start, length, decision and class stay free, so the copy can meet
every one of the 33 positions of the egress pattern. Because there is no fast
path, an underrun needs a launch before the end. The depth of 58 reaches the
launch at step 51 and the strobe after it, which a 10G pattern sends at most
5 cycles later. Note that a frame can't
launch on its prefill and then run dry at 10G to 10G within this depth,
because 9 of its 10 words are in the FIFO at the launch. So the task shows
that the launch rule, the prefill on the header beat and the egress FIFO work
together, while the margin of the prefill rule for long frames and shared
streams rests on the argument in `Prefill`_ and on the simulations
(``tg_underrun_chk`` in every top-level case).

A single run of ``bmc3`` to step 58 does not fit the CPU limit. In one run of
this model ABC's own clock read 73 seconds at step 41 and 178 at step 44,
about 1.35 times more for each step, which puts step 57 past an hour. Checked
from step 45 on, the same steps take 433 seconds of CPU time, because
``bmc3`` then solves nothing for the steps before. So
``underrun_buffered_early`` checks steps 0 to 44 and ``underrun_buffered``
steps 45 to 57 (``bmc3 -S 45``), which together are a bounded proof to depth
58. ``reach_buffered`` starts at step 50 in the same way, which is enough for
a reach.

The model was narrowed step by step to get there. With egresses 1 and 2 and
a free receive phase, ABC's clock read 292 seconds at step 42 with one frame
and 176 seconds at step 40 with any number of frames. Where an egress could
become idle, so that the fast path was explored as well, it read 119 seconds
at step 23. These runs shared the machine at a load of 15 to 20. ABC's
PDR on the one-frame model with egresses 1 and 2 and a free receive phase had
not converged after about 9 minutes of CPU time. Its first pass reached frame
24, where it timed out on some of the assertions, and the passes after it
started again from frame 1. Like order, underrun counts words against strobes
over tens of cycles, which needs an invariant tying the buffer writer, the
read stream and the egress FIFO together, and we did not write one.

Speed commits at any cycle are taken only by the speed model, whose
cut-through copies are on the fast path. With ``FREE_SPEED`` the buffered
model would let the frame arrive at 25G and raise its prefill, which needs
over 33 words, so it was not tried.

A bounded proof says little if its cases never happen within the depth. Each
reach task keeps one assertion that states the opposite of a case, and passes
only when it fails within the depth:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - task
     - case
   * - ``reach_stored``
     - a copy read from the buffer reaches an egress
   * - ``reach_stored_end``
     - a copy read from the buffer leaves to its end beat, with every port at
       25G and in store-and-forward mode
   * - ``reach_second``
     - a second frame of one ingress and class reaches an egress that has
       seen the first, so the order check compares two frames
   * - ``reach_cut_end``
     - a cut-through copy leaves to its end beat
   * - ``reach_quiet``
     - an ingress that has used pages goes quiet for 8 cycles, so the leak
       check applies
   * - ``reach_full``
     - a frame is refused because earlier frames hold the pages it needs
   * - ``reach_buffered``
     - in the buffered model, a copy read from the buffer launches on its
       prefill, before its end
   * - ``reach_handover_stored``
     - with every port at 25G and in store-and-forward mode, an egress
       granted behind an ending copy is handed over at its release
   * - ``reach_handover_switch``
     - on the plain model, an egress granted behind an ending copy is
       handed over at its release
   * - ``reach_handover_swept``
     - on the swept model, an egress granted behind an ending copy is
       handed over at its release
   * - ``reach_passes``
     - on the arbiter alone, the egress of a ready reservation is granted to
       other ingresses three times, so the egress share of the round bound
       counts real passes
   * - ``reach_claims``
     - on the arbiter alone, an aged CPU copy waits while two other ingresses
       claim the CPU egress, so the claim share of the CPU bound counts real
       claims

Results
^^^^^^^

These are the results of the last run of ``make formal FORMAL_JOBS=2`` on this
tree, on the shared 8-core machine at a load of about 30 from other work. It
took about 61 minutes of wall time, two tasks at a time, and failed on
``underrun_speed``, which ran into the CPU limit at depth 24. Its row is from
a later run of that task alone at depth 24 with CaDiCaL as the solver of
``bmc3``. The three tasks of the
buffered model were added while the run was going and were run by name
beside it (``run_formal.py underrun_buffered_early underrun_buffered
reach_buffered``). Every task stays within the CPU limit of 900 seconds
(``FORMAL_CPU_LIMIT``), and the wall limit is three times that. The figures
are what ``run_formal.py`` reports for each task's proof run, without the
shared preparation of the switch harness's models. At this load CPU times come
out well above those of an idle machine (``whole`` took 473 seconds against
182 in an earlier run at a lighter load). The tasks add up to about 4,250
seconds of CPU time here, so on 8 idle cores with three tasks at a time the
target should take well under the half hour that CI allows it, but that run
was not timed.

The five tasks of the swept model came after that run as well. They were run
by name, two at a time, at a load of about 24 (``run_formal.py whole_swept
pages_swept order_swept underrun_swept reach_handover_swept``), and all of
them run ``bmc3`` with CaDiCaL. In a trial to depth 29 at a load of about
40, ``whole_swept`` spent 154 seconds of ABC's clock on step 26 alone, and we
stopped the trial in step 27 for time. So the depths stay at 27, where every
task keeps a wide margin to the CPU limit. ``order_swept_late`` was run by
name after them, alone. The six tasks add about 1,430 seconds of CPU time to
``make formal``, while ``underrun_speed`` at depth 24 takes about 220 fewer
than it did at depth 22 with the default solver. The run of the ``whole_*``
assertions over steps 27 to 29 (887 seconds) and a first run of
``order_swept_late`` (574 seconds) were made with ``sby`` alone under the
same CPU limit, beside each other.

The claim of the CPU egress came after that run. Its tasks and the other
arbiter tasks were then run again alone on the arbiter with the claim, two at
a time: ``exclusive``, ``round`` and ``round_egress`` proved, ``round_cpu``
proved in 11 seconds, ``reach_passes`` and ``reach_handover`` reached at steps
21 and 7, and ``reach_claims`` reached at step 14 in 28 seconds. Of the switch
tasks only ``underrun`` (bounded to depth 22, 386 seconds) and ``env`` (bounded
to depth 26, 73 seconds) were run again, because a stream to the CPU now takes
its turn at the crossbar input. The other switch tasks were not run again.

.. list-table::
   :header-rows: 1
   :widths: 22 42 12 12 12

   * - task
     - result
     - CPU (s)
     - wall (s)
     - memory (MB)
   * - ``whole_stored``
     - bounded to depth 32
     - 496
     - 869
     - 806
   * - ``whole``
     - bounded to depth 22
     - 473
     - 821
     - 812
   * - ``underrun``
     - bounded to depth 22
     - 501
     - 875
     - 772
   * - ``underrun_buffered``
     - bounded to depth 58 (steps 45 to 57), run by name
     - 433
     - 753
     - 395
   * - ``underrun_buffered_early``
     - bounded to depth 45, run by name
     - 77
     - 139
     - 397
   * - ``underrun_speed``
     - bounded to depth 24 with ``bmc3 -c``, run by name after the failure at depth 24
       with the default solver (950 seconds of CPU time)
     - 258
     - 636
     - 757
   * - ``whole_swept``
     - bounded to depth 27, run by name
     - 256
     - 276
     - 815
   * - ``order_swept_late``
     - bounded to depth 30 (steps 27 to 29), run by name
     - 595
     - 620
     - 799
   * - ``pages_swept``
     - bounded to depth 27, run by name
     - 186
     - 204
     - 785
   * - ``order_swept``
     - bounded to depth 27, run by name
     - 165
     - 177
     - 803
   * - ``underrun_swept``
     - bounded to depth 27, run by name
     - 132
     - 143
     - 779
   * - ``order``
     - bounded to depth 24
     - 367
     - 578
     - 801
   * - ``pages``
     - bounded to depth 26
     - 205
     - 364
     - 788
   * - ``env``
     - bounded to depth 26
     - 80
     - 160
     - 770
   * - ``exclusive``
     - proved
     - 114
     - 239
     - 111
   * - ``round``
     - proved
     - 23
     - 58
     - 97
   * - ``round_egress``
     - proved
     - 87
     - 172
     - 97
   * - ``reach_stored_end``
     - reached at step 30
     - 81
     - 152
     - 772
   * - ``reach_handover_stored``
     - reached at step 28
     - 135
     - 259
     - 781
   * - ``reach_buffered``
     - reached at step 51, run by name
     - 167
     - 305
     - 399
   * - ``reach_stored``
     - reached at step 24
     - 63
     - 126
     - 772
   * - ``reach_second``
     - reached at step 21
     - 84
     - 163
     - 796
   * - ``reach_cut_end``
     - reached at step 15
     - 63
     - 122
     - 775
   * - ``reach_quiet``
     - reached at step 23
     - 62
     - 119
     - 774
   * - ``reach_full``
     - reached at step 15
     - 59
     - 112
     - 776
   * - ``reach_handover_switch``
     - reached at step 26 with ``bmc3 -c``, run by name after the swept
       model (not reached within depth 26 with the default solver, 121
       seconds)
     - 118
     - 129
     - 772
   * - ``reach_handover_swept``
     - reached at step 26, run by name
     - 91
     - 99
     - 783
   * - ``reach_passes``
     - reached at step 21
     - 59
     - 116
     - 284
   * - ``reach_handover``
     - reached at step 7
     - 20
     - 40
     - 109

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
     - two register stages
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
the units.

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
compensation.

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
order: a DA lookup of one of its two ports (a held one first), the next row
write from the update engine, then the oldest SA lookup. An SA lookup not
served within four cycles is dropped and counted.

The unicast and multicast tables are two-way cuckoo hashes with four entries
per bucket. We sized them at 1,280 and 640 buckets per way, 25% above the 8,192
and 4,096 entries that must always fit, because a two-way table with four-entry
buckets fills to only about 95%. An eight-entry stash per table, searched with
the buckets, catches what cuckoo moves cannot place. The two bucket hashes are
different CRC-16 functions, and the bucket index is the hash times the bucket
count, shifted down, never a divide.

The multicast bucket hashes the VID and the group's low 23 bits, which the
multicast MAC DA already carries, so the RAM read starts from the first word.
The match still compares the whole group once the IPv4 header is in. At 10G
the early decision uses the union of the maps of all entries with the VID and
those 23 bits, one entry in the normal case.

Update engine
~~~~~~~~~~~~~

The update engine is the only writer of the tables. It runs CPU commands,
learning and aging. It reads the master, writes a whole bucket row to the
master and queues the same row write, in order, to every copy. A command
completes only when every copy has applied it. A cuckoo insert moves at most
eight entries and writes each entry's new place before clearing its old one,
so every entry can be found in every copy in every cycle.

Learning requests come from the SA lookups. A miss or a move sends a learn
request and a hit with its hit bit clear sends a refresh. They are held until
the frame ends and dropped if the frame is bad, so a bad frame never teaches
the table anything.

Buffer manager
--------------

Each port and the CPU port have 16 KiB in four one-port banks of 256 x 128
bits, interleaved by word. The write never stalls, and a read that meets the
write on a bank waits one cycle. Pages are 256 bytes (16 words). The free list
is a FIFO of page numbers, with a page link table and a frame descriptor
indexed by the frame's first page.

Page accounting
~~~~~~~~~~~~~~~

A stored frame starts on a fresh page and takes one header word plus one word
per 16 bytes, so a frame of L bytes takes ceil((L + 16) / 256) pages.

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

Queues
~~~~~~

Each buffer manager keeps 33 unicast virtual output queues and one multicast
queue, as lists of frames. The multicast descriptor holds the residual port
map and the number of copies still outstanding. The CPU copy of any frame
always goes to the CPU queue and never into a multicast residual map, so a CPU
that stops reading holds up nothing but its own queue. CPU copies are dropped
at enqueue while the ingress's CPU queue holds more pages than
``CPU_PAGE_LIMIT``.

Order per ingress, egress and class follows from the queues being FIFOs and
from three rules. The fast path to an egress needs zero queued copies of the
same class from that ingress to that egress. A unicast frame goes to the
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
crossbar input at once, interleaved word by word. The bypass, when active, is
one of them and its beats always go first, and the words that arrived before
the grant wait in an eight-beat holding FIFO. Each ingress has two bypass
units that take alternate frames. At 25G the lookup result of a 64-byte frame
appears only after its last beat, and the next frame's header can arrive a
cycle later, while the first unit still waits for its grant or drains its
holding FIFO. With one unit that second frame would miss the fast path and
leave 7 to 13 cycles late. The two units never send in the same cycle, because
a frame's holding FIFO is empty by about SOF + 17 and the next frame can be
granted no earlier than its own SOF + 9. Each read stream sends a header beat
and then data, never ahead of the writer, and is paced by credits from its
egress FIFOs. A read stream is admitted only while the line rates of the
ingress's active read streams add up to at most 37.5 Gb/s, which leaves room
for header beats and bank conflicts. The fast path is never refused for this
budget, and a stream to the CPU reserves nothing and takes the cycles left
over.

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
     - ``req_uc_q``, ``req_mc_q``, the copies that can be watched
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
cycle on. The read budget of an ingress is counted in units of 2.5 Gb/s: 15
units in all, 4 for a 10G stream and 10 for a 25G stream. A stream is freed
and its rate returned in the cycle after its release.

The fast path works in the cycle the lookup result appears. Every egress in the
frame's map that runs at the ingress speed, is idle (no connection, no grant in
flight, FIFO, editor and framer empty) and has no other requester in that
cycle is granted to the ingress, provided it has a free stream. All fast-path
copies of a frame are granted in one cycle and share one stream. The remaining
copies are queued. A normal grant that has stood at an egress for a full cycle
counts as a grant in flight. Until then the fast path wins the egress, as the
interface specification states for a copy queued in the same cycle, and after
that the normal path keeps it, so a run of fast-path frames cannot hold a
queued copy back.

Reservation
~~~~~~~~~~~

Round-robin at the egresses alone does not bound the wait of a queue head. An
ingress whose streams are all busy asks for nothing, so the egress pointer
passes it, and when a stream frees, the fast path or another head of the same
ingress can take it first. This can go on for as long as the ingress stays
loaded.

We therefore let every ingress watch one of its requesting copies at a time.
The copies are the unicast and multicast copies to each Ethernet egress (64 in
the 32-port build), taken round-robin from a pointer that moves past each copy
it watches, and the watch moves on when that copy is granted or its request
drops. The CPU egress is left out, because its grant also waits for the CPU.
A watched copy that has waited ``RESERVE_AGE`` cycles (128, or 8 in the
4-port build so that proofs stay short) is reserved. While
the reservation holds:

* the reserved copy asks for its egress once the ingress has a free stream
  and the budget for its speed,
* other copies of the ingress ask only while a second stream is free and the
  budget covers them on top of the reserved rate,
* the fast path of the ingress needs two free streams once the reserved copy
  fits the budget. Before that the copy could not use the stream, so the fast
  path and CPU copies may take it.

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
reserved rate. From the cycle its masked request is registered, its request
to ``e`` stands in every cycle. Each normal grant of ``e`` moves the pointer of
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
That figure rests on the accept argument and is not proved, while the counts
of rounds and grants are asserted by the bound checker ``tg_arbiter_chk`` in
every simulation, together with checks that an ingress with a requesting copy
always watches one and that a watched copy is reserved once it has waited
long enough.

The CPU egress is served one frame at a time, and only when the CPU egress FIFO
has room for the whole frame, so a slow CPU never holds a crossbar input.

The crossbar has two register stages. Each output is connected to one input
and stream for the length of a transfer and takes only that stream's beats.
Several outputs on one stream is the multicast fan-out.

Egress
------

The order is crossbar, egress FIFO, editor, framer. Putting the editor after
the FIFO lets the PTP update use the real departure time.

The egress FIFO holds 256 words. It asserts room while at least 8 words are
free beyond all that can still be in flight, and the round trip from room to a
source and back through the crossbar is at most six cycles. Bypass beats are
not paced by room, because the egress drains at least as fast as the ingress
fills.

The editor removes the original FCS (kept as payload in the append trailer
mode), removes the VLAN tag when the copy's untag bit is set, applies the
one-step transparent clock and appends the trailer. A frame shortened by
untagging is padded back to 60 bytes. The framer generates the FCS over what it
sends, ends the frame with /T/, keeps the average gap at 12 bytes with a
deficit idle count and starts frames in lane 0 or 8.

A frame that comes through the bypass launches /S/ at the first strobe at or
after its ingress SOF cycle plus 12 (10G ingress) or 14 (25G ingress). The arbiter sends a
launch notice to the egress in the cycle after a fast-path grant, so the framer
can put out /S/ before the data arrives. Such a frame starts in lane 8, and the
preamble in the upper half of the word buys the eight bytes of time that the
first data word may still need. While a frame is open and its next word has
not arrived, the framer's output register holds /E/ /T/, so a late word ends
the frame as bad rather than putting idles inside it. Every frame read from the
buffer, cut-through or stored, launches once 224 words or its end are in the
FIFO, so a read that the bypass slows down cannot underrun the framer.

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
     - the last word, with the FCS, is at the receive pins. Its CRC verdict
       reaches the end beat within two cycles and travels with it, so a bad
       frame is stomped on the wire.

Meanwhile the data words take at most seven cycles from the receive pins to the
transmit output register, both crossbar stages included, and the 10G egress
takes them no faster than they arrive. The same frame at 25G leaves four
cycles of this budget spare.

The PTP update sets the lower bound on that data path. The UDP checksum leaves
in the third word after /S/, 12 cycles later at 10G, and depends on the old
correctionField, which reaches the receive pins in the fifth word, at cycle 17
at the latest. So the bypass from receive pins to transmit output register may
take at most seven cycles, with the checksum update folded into the last stage.

Latency budget
--------------

.. list-table::
   :header-rows: 1

   * - step
     - done by cycle (10G, /S/ in lane 8)
   * - first word registered, key parsed, hash formed
     - 6
   * - bucket read and match, with one cycle of wait for the paired port
     - 8
   * - fast-path grant
     - 9
   * - grant reaches the egress framer
     - 10
   * - /S/ in the transmit output register
     - 11
   * - /S/ leaves, first strobe at or after cycle 12
     - 16

10G strobes are four or five cycles apart, so /S/ must be ready by cycle 12 to
leave by cycle 16. At 25G strobes are one or two cycles apart, and the launch
at cycle 14 leaves by cycle 15.

Example: a multicast frame to idle and busy egresses
----------------------------------------------------

Port 3 runs at 25G and receives a frame for a group whose map is ports 5, 9
and 17 and the CPU. Port 5 is a 25G port and idle, port 9 is a 25G port busy
with another frame, and port 17 is an idle 10G port.

1. The lookup result appears. Only port 5 is of the ingress speed, idle and
   without a queued multicast copy from port 3, so the fast path grants port 5
   and the frame streams to it through the bypass. It leaves port 5 by cycle
   15.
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

Counters are 64 bits, exact and read atomically. Each event is first added to a
narrow accumulator per port and counter (12 bits for frame counts, 26 for byte
counts). A scan walks all 33 x 23 accumulators, one a cycle, and adds each into
its 64-bit word in the counter RAM with a three-stage read-modify-write, so
every accumulator is flushed every 759 cycles. A software read of a low half
forces a flush of that counter into the next slot and returns the sum, so a
read never misses an event. Until the first scan pass has reached a word, the
RAM holds no count and the accumulator alone is the value, which is how the
counters read zero after reset without clearing the RAM.

``PORT_STATUS.busy`` is timed rather than tracked. After a stop it is held for
65 ticks of 4,096 cycles, which covers the worst case of every buffer full of
copies waiting behind one 10G egress (33 x 16 KiB at 10 Gb/s, about 432 us).

Reset
-----

There is one reset input, asynchronous and active low, released through the
block's reset synchronizer. RAM contents are not reset. After reset an init
engine clears the table copies, writes the default VLAN and builds the free
lists. Until it finishes, receive ports drop frames, the CPU stream input holds
``tready`` low and table commands report busy, while registers work from the
first cycle.

Verification
------------

The proofs run on the 4-port build with 8 pages per port. They show that every
page returns to the free list exactly once, that no egress takes two sources
in a cycle and every granted frame leaves whole, that a queue head is granted
within a stated number of rounds, that order holds per ingress, egress and
class, and that a cut-through frame never underruns its egress.

The top-level testbench drives PCS models whose strobes come from one pattern
generator per speed, plus models of the CPU stream and the register bus. A
transaction-level model in Python, fed with frames built by scapy, gives each
egress frame's bytes and, where the interface specification fixes it, its
departure cycle. Egress captures are checked with tshark and every FCS with
zlib's CRC-32. The units that are hardest to reach from the top have their own
testbenches under ``dv/unit``. The make targets are described in the README.

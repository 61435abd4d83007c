Tugtupite-LLS interface specification
======================================

Tugtupite-LLS is the switching subsystem of a 32-port 10/25 Gigabit Ethernet
cut-through switch. Each Ethernet port meets its PCS through a 128-bit
XGMII-style word in each direction, the management CPU sends and receives
frames through a pair of AXI4-Stream ports and reaches every register and
table through AXI4-Lite, and a time base keeps the time of day that stamps
every frame. Inside, the CPU is a 33rd port (port index 32 in the shipped
build).

This document gives everything that can be seen at the pins of the top module
``tg_switch``. It is written so that a testbench and a reference model can be
built from it alone. Internal structure is described in the design document
(*Tugtupite-LLS design*).

Builds
------

The design has one set of sources and three builds, chosen by macros:

.. list-table::
   :header-rows: 1

   * - build
     - ``TG_NUM_PORTS``
     - ``TG_PAGES_PER_PORT``
     - use
   * - shipped
     - 32
     - 64
     - the product
   * - layout
     - 8
     - 64
     - place and route
   * - proof
     - 4
     - 8
     - formal proofs

In the text below ``N`` is the number of Ethernet ports. The CPU port has index
``N``, so port maps are ``N + 1`` bits wide with the CPU in bit ``N``. Per-port
registers and counters are indexed by port number, so the CPU's sit at index
``N`` and move with the build. Registers of ports that a build lacks are
unmapped.

Clock
-----

There is one clock, ``clk``, at 322.265625 MHz (period 3.103 ns). Every port,
both directions, and both bus interfaces are synchronous to it. Inside the
switch one 128-bit word moves per cycle, 41.25 Gb/s, which is 1.65 times a
25G line and 4.125 times a 10G line.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 56

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - core clock
   * - ``rst_n``
     - in
     - 1
     - block reset, active low, asserted asynchronously
   * - ``xgmii_rx_valid``
     - in
     - N
     - receive word of port p is valid in this cycle
   * - ``xgmii_rx_data``
     - in
     - N x 128
     - receive data, lane i in bits ``[8i+7:8i]``
   * - ``xgmii_rx_ctrl``
     - in
     - N x 16
     - receive control flags, bit i for lane i
   * - ``xgmii_tx_strobe``
     - in
     - N
     - the PCS model takes the transmit word of port p in this cycle
   * - ``xgmii_tx_data``
     - out
     - N x 128
     - transmit data, lane i in bits ``[8i+7:8i]``
   * - ``xgmii_tx_ctrl``
     - out
     - N x 16
     - transmit control flags
   * - ``s_axis_tdata``
     - in
     - 128
     - CPU inject stream data, byte i in bits ``[8i+7:8i]``
   * - ``s_axis_tkeep``
     - in
     - 16
     - valid bytes of the beat
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of a frame
   * - ``s_axis_tvalid``
     - in
     - 1
     - beat offered
   * - ``s_axis_tready``
     - out
     - 1
     - beat taken when asserted with ``s_axis_tvalid``
   * - ``m_axis_tdata``
     - out
     - 128
     - stream to the CPU, byte i in bits ``[8i+7:8i]``
   * - ``m_axis_tkeep``
     - out
     - 16
     - valid bytes of the beat
   * - ``m_axis_tlast``
     - out
     - 1
     - last beat of a frame or event message
   * - ``m_axis_tvalid``
     - out
     - 1
     - beat offered
   * - ``m_axis_tready``
     - in
     - 1
     - the CPU takes the beat
   * - ``s_axil_awaddr``
     - in
     - 16
     - write address, bytes
   * - ``s_axil_awvalid``
     - in
     - 1
     - write address valid
   * - ``s_axil_awready``
     - out
     - 1
     - write address taken
   * - ``s_axil_wdata``
     - in
     - 32
     - write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - write byte strobes
   * - ``s_axil_wvalid``
     - in
     - 1
     - write data valid
   * - ``s_axil_wready``
     - out
     - 1
     - write data taken
   * - ``s_axil_bresp``
     - out
     - 2
     - write response, OKAY (0) or SLVERR (2)
   * - ``s_axil_bvalid``
     - out
     - 1
     - write response valid
   * - ``s_axil_bready``
     - in
     - 1
     - write response taken
   * - ``s_axil_araddr``
     - in
     - 16
     - read address, bytes
   * - ``s_axil_arvalid``
     - in
     - 1
     - read address valid
   * - ``s_axil_arready``
     - out
     - 1
     - read address taken
   * - ``s_axil_rdata``
     - out
     - 32
     - read data
   * - ``s_axil_rresp``
     - out
     - 2
     - read response, OKAY (0) or SLVERR (2)
   * - ``s_axil_rvalid``
     - out
     - 1
     - read data valid
   * - ``s_axil_rready``
     - in
     - 1
     - read data taken
   * - ``pps_in``
     - in
     - 1
     - 1PPS input, asynchronous
   * - ``pps_out``
     - out
     - 1
     - 1PPS output

The AXI4-Lite ports carry no ``prot`` signals. Port p of the XGMII-style
vectors is slice p of each packed array (``xgmii_rx_data[p]``).

PCS interfaces
--------------

Word format
~~~~~~~~~~~

A word holds 16 lanes. Lane 0 is the first byte on the wire. A lane with its
control flag set carries a control character:

.. list-table::
   :header-rows: 1

   * - character
     - code
   * - idle /I/
     - 0x07
   * - start /S/
     - 0xFB
   * - terminate /T/
     - 0xFD
   * - error /E/
     - 0xFE

A frame is sent as /S/, six preamble bytes (0x55) and the SFD (0xD5), followed
by the frame from the destination address to the FCS, and closed by /T/ in the
lane after the last FCS byte. /S/ is always in lane 0 or lane 8. Lanes after
/T/ in the same word hold /I/, or /S/ in lane 8, and words between frames hold
/I/ in every lane.
Frame lengths in this document count from the first byte of the destination
address to the last byte of the FCS.

PCS strobes
~~~~~~~~~~~

The PCS models deliver exactly the line rate. A port at 25 Gb/s is valid in 20
of every 33 cycles and a port at 10 Gb/s in 8 of every 33. The pattern is
fixed. With ``k`` equal to 20 at 25G and 8 at 10G, and ``n`` counting cycles
from a reference cycle ``n = 0``, the strobe is asserted in cycle ``n``
exactly when::

    (n * k) mod 33 < k

This spreads the ``k`` strobes of each 33 cycles evenly. Successive 10G
strobes are four or five cycles apart and successive 25G strobes one or two.

The transmit strobes of every port running at one speed must be phase-aligned
(the same reference cycle, so the same strobe in every cycle). The 10G and 25G
patterns may have any phase against each other. The receive valid of each port
follows the same pattern for its speed, at any phase. When a port changes
speed its models change pattern at a frame gap, at the cycles that `Speed
changes`_ gives.

Receive
~~~~~~~

The receive word of port p is read in every cycle in which
``xgmii_rx_valid[p]`` is high and ignored otherwise. The receive MAC accepts
the framing above and checks each frame:

.. list-table::
   :header-rows: 1

   * - check
     - condition
     - outcome
   * - FCS
     - CRC-32 over the frame differs from its FCS
     - bad, counted as ``CNT_DROP_FCS``
   * - runt
     - frame shorter than 64 bytes
     - bad, counted as ``CNT_DROP_RUNT``
   * - oversize
     - frame longer than the port MTU
     - cut at MTU bytes, bad, counted as ``CNT_DROP_OVERSIZE``
   * - code error
     - a control character other than /T/ inside the frame, /E/ and /S/
       included
     - bad, counted as ``CNT_DROP_CODE``

A frame counts one reason only, the first of code error, oversize, runt and
FCS that applies. The drops of its forwarding decision (``CNT_DROP_VLAN``,
``CNT_DROP_ADMISSION``, ``CNT_DROP_CPU_LIMIT``) are counted at the decision,
also for a frame that later proves bad.

A frame that has ended bad before its final decision may be decided up to 1
cycle later than `Fast path`_ gives at 25G and 2 cycles later at 10G, or not at
all, may have its copies dropped or sent stomped, and the drops of its decision
may go uncounted.

A /S/ inside a frame ends that frame with a code error and starts a new one,
which is received, stamped and counted as a frame that starts after a gap. It
may be decided up to 4 cycles later than `Fast path`_ gives at 25G and 1 cycle
later at 10G, as may a frame of that port whose /S/ comes in the next cycle.
The frame it ends holds every byte received before the /S/, and its last four
bytes are taken as its FCS, so its stomped copies are edited as any copy is
(untagging, padding and trailer) and close with an inverted FCS. A /S/ in lane
0 inside a frame starts nothing when a control character other than /E/ follows
in lanes 8 to 15 of its word, and of a word with /S/ in both lane 0 and lane 8
only the lane-8 /S/ starts a frame. In both cases the open frame ends at lane 0
with a code error. Any other control character than /T/ and /E/ inside a frame
ends the frame there with a code error. /E/ does not end a frame and counts as
one of its bytes. The receive MAC takes any gap that puts /S/ in lane 0 or
lane 8.

A bad frame is never sent from the buffer after its end.
A copy that has started when the verdict comes always leaves, whole and
stomped (see `Transmit`_), and every other copy is dropped. A copy has started
once it is granted on the fast path, even when the verdict comes before its
/S/, and once its read from the buffer is granted. The grant of a read is not
seen at the pins, so a cut-through copy read from the buffer whose /S/ has not
left when the frame ends may either leave stomped or be dropped. A stored copy
is read only after its frame has ended good, so it is never stomped for an
error of its own frame.

Transmit
~~~~~~~~

The PCS model of port p takes ``xgmii_tx_data[p]`` and ``xgmii_tx_ctrl[p]`` in
each cycle in which ``xgmii_tx_strobe[p]`` is high. In other cycles the outputs
carry no meaning. When it has nothing to send, the port sends /I/ in every
lane.

Frames leave with the framing above, /S/ in lane 0 or 8 and a new FCS computed
over the bytes sent.

The gap between frames is kept at an average of 12 bytes with a deficit idle
count. The gap is the number of lanes from a frame's /T/ (included) to the
next /S/ (excluded), every lane of an idle word included. The deficit ``d`` is
0 after reset and after a soft reset or disable of the port, and after each
gap it becomes ``max(0, d + 12 - gap)``. The framer guarantees:

* every gap is at least ``d + 5``, with ``d`` the deficit before it, so no gap
  is shorter than 5 bytes and ``d`` never exceeds 7;
* when the next frame is ready, the gap is the shortest one that puts /S/ in
  lane 0 or 8 and meets the first rule, which lies between ``d + 5`` and
  ``d + 12``, so between 5 and 19 bytes;
* any ``n`` consecutive gaps add up to at least ``12n - 7`` bytes, and ``n``
  consecutive gaps that all follow the second rule add up to at most
  ``12n + 7``, so back-to-back frames average 12 bytes.

Because /S/ can only be in lane 0 or 8, the possible gaps after a given /T/
are 8 apart. A window of 9 to 15 bytes, which the rule with a start every four
lanes keeps, misses one value modulo 8, so with starts every eight lanes the
deficit must range over 0 to 7 and the window is ``d + 5`` to ``d + 12``.

A gap is longer than the second rule gives when the next frame is not ready,
and in these cases, where /S/ goes to lane 8 although lane 0 would do:

* a copy launched on the fast path starts in lane 8 at its launch cycle;
* a frame read from the buffer starts in lane 0 only once its first word is
  in the framer;
* a runt read from the buffer whose end reaches the editor, with fewer than
  48 bytes passed on, before its /S/ has left may start in lane 8;
* a frame read from the buffer may start in lane 8 from the cycle in which a
  new speed of its port is committed up to and including the first /S/
  strobe, five or more cycles after that cycle, that does not share its word
  with the /T/ of the frame before.

For example, with ``d = 0`` and a frame whose /T/ is in lane 3, the shortest
gap that meets the first rule and puts /S/ in lane 8 is 5 bytes, and ``d``
becomes 7. The next gap must then be at least 12 bytes.

A frame that ends in error is stomped. It is sent whole, with every bit of its
FCS inverted, /E/ in the lane that follows the last FCS byte and /T/ in the
lane after that. A receiver sees a code error and an FCS error. A frame that
must end before all its bytes are sent (when its egress stops, see `Port
enable and soft reset`_) ends with /E/ in lane 0 and /T/ in lane 1 of the next
word. Bad received frames,
copies stomped by a late forwarding decision and copies whose ingress port
entered soft reset during the frame all leave this way.

Launch rule and latency
~~~~~~~~~~~~~~~~~~~~~~~

Cycle 0 of a frame is the cycle in which its /S/ is valid at the receive pins.
A copy granted on the fast path, which goes through the bypass, leaves with /S/
in the first strobe cycle of the egress at or after cycle ``L``, where ``L`` is
12 for a 10G ingress and 15 for a 25G ingress. A copy read from the buffer,
whether cut through while the frame is still arriving or stored whole, leaves
once at least its prefill threshold (at most 486 words, header included) or its
end are in the egress FIFO, so its departure cycle is not fixed. With PTP
correction on at the egress, such a copy also waits until the egress holds its
old correctionField, or has seen enough of its first 64 bytes (or its end) to
find no event message to correct. An event message over UDP may start in lane
8 from the cycle in which the egress takes its old correctionField.

.. list-table::
   :header-rows: 1

   * - quantity
     - value
   * - ``L`` at 10G ingress
     - 12 cycles
   * - ``L`` at 25G ingress
     - 15 cycles
   * - latency, /S/ in to /S/ taken by the egress PCS model
     - at most 16 cycles (49.6 ns)

The latency bound holds for every copy granted on the fast path (see `Fast
path`_), which covers every 10G to 10G and 25G to 25G pair whose egress is idle
in the frame's decision cycle, for frames of 64 to 9,216 bytes, with the
trailer and PTP correction on.

A 10G ingress feeding a 25G egress is always stored first. A 25G ingress can
cut through to a 10G egress.

The prefill threshold ``P`` of a copy read from the buffer is set from the MTU
of its ingress port as taken at the frame's SOF and from the two port speeds,
with no regard to the frame's own length. For a frame injected by the CPU the
MTU is 9,216 bytes (the longest inject and its FCS), whatever the CPU port's
``PORT_MTU``. The ingress speed is 25G if the port
received the frame at 25G or is committed to 25G when the copy's read begins.
The egress speed is the speed the copy leaves at (see `Speed changes`_). A
copy whose egress is committed to 25G after its read began, and was committed
to 10G when it began, takes the raised row of the table::

  W = (MTU + 31) >> 4
  P = min(W, ((W * k + 15) >> 4) + 8, 448)

The raised row of a 25G ingress is the exception. It counts in sixty-fourths
and has a cap of its own, which the egress FIFO can still hold::

  P = min(W, ((W * 53 + 63) >> 6) + 8, 488)

.. list-table::
   :header-rows: 1

   * - ingress to egress
     - ``k``
     - ``P`` at MTU 1,518
     - ``P`` at MTU 9,216
   * - 25G to 25G
     - 12
     - 80
     - 441
   * - 25G to 10G
     - 10
     - 68
     - 369
   * - 10G to 25G
     - 7
     - 50
     - 261
   * - 10G to 10G
     - 1
     - 14
     - 45
   * - 25G to 10G raised to 25G
     - 53 / 64
     - 88
     - 486
   * - 10G to 10G raised to 25G
     - 10
     - 68
     - 369
   * - any to the CPU port
     - 16
     - 96
     - 448

A copy of a frame shorter than ``P`` words therefore leaves once it is whole in
the FIFO. How soon the ``P`` words arrive depends on the other traffic of the
ingress, which is why the departure cycle is not fixed. A buffered copy must
never underrun its egress. Note that ``P`` is at most 486 words, so every
copy can reach it in the 512-word egress FIFO and none is dropped for it.

Fast path
~~~~~~~~~

A frame's copies are decided in its decision cycle ``D``. Each copy whose
egress is idle in that cycle is granted on the fast path and leaves at its
launch cycle. The other copies are read from the buffer. With ``V1`` and
``V3`` the first and third cycles after cycle 0 in which the ingress's receive
valid is high, ``D`` is:

.. list-table::
   :header-rows: 1

   * - ingress
     - decision cycle ``D``
     - range
   * - 10G
     - ``V1 + 3``, one cycle later when the lookup waits for the other port of
       its pair
     - 7 to 9
   * - 25G
     - ``V3 + 3``, and at least 8 when /S/ is in lane 8 of the word of the
       ingress's previous /T/, unless the frame that /T/ ends is shorter
       than 32 bytes, when it may stay ``V3 + 3``
     - 7 or 8

Ports ``2k`` and ``2k + 1`` share a table copy, which takes the first-word
lookup of one of them a cycle. When both ports have ``V1`` in the same cycle,
port ``2k + 1`` waits a cycle. A lookup that has waited goes first, so port
``2k`` waits when its ``V1`` falls in the cycle after a ``V1`` of port
``2k + 1`` that waited. At 25G the wait does not change ``D``.

A copy to egress ``e`` is granted on the fast path in cycle ``D`` exactly when
all of these hold:

* ``e`` is in the frame's map (at a 10G ingress the early map, see
  `Forwarding`_), is not the CPU port and is committed to the speed the frame
  was received at in cycles ``D - 2`` and ``D - 1``, and the ingress port is
  committed to that speed in cycle ``D - 2``;
* the ingress is an Ethernet port in cut-through mode (frames from the CPU
  are always stored), and both ports are enabled and out of soft reset;
* no frame of another ingress has ``e`` in its map with the same decision
  cycle and passes the other conditions (then neither copy takes the fast
  path);
* ``e`` is idle: every copy sent to ``e`` from a frame decided before ``D`` has
  had its /T/ taken by cycle ``D - 2``. The cycle that counts is that of the
  strobe that takes the word holding /T/ when /T/ is in lanes 0 to 12, and the
  next strobe of ``e`` after it when /T/ is in lanes 13 to 15. A copy that is
  still waiting in the buffer of another ingress is treated under `Requests
  that meet`_. Any other copy decided before ``D`` and not yet gone keeps ``e``
  busy.

For example, a 10G frame with ``V1 = 4`` has ``D = 7``. If the egress took the
previous frame's /T/ in lane 5 at its strobe in cycle 3, the egress is idle
and the copy leaves at the first strobe at or after cycle 12. Had that /T/
been in lane 14, the next strobe (cycle 7 or 8) would count, and the copy would
be read from the buffer instead.

All fast-path copies of a frame are granted in the same cycle and launched by
the same rule, so copies to idle egresses of one speed leave in one cycle,
because the strobes of one speed are aligned. Across speeds no such cycle
exists. A copy to an egress of the other speed never takes the fast path (10G
to 25G is stored first, 25G to 10G is read from the buffer), and the 10G and
25G strobe patterns have free phase. Copies to egresses of the ingress speed
miss the common cycle in these cases:

* the egress is not idle by the rule above, because a copy of an earlier
  frame is still queued for it, or the tail of an earlier copy (such as the
  previous frame of the same ingress at full rate) has not left by
  ``D - 2``;
* another ingress asks for the same egress on the fast path in the same cycle,
  or waits for it with a normal grant that has stood for a cycle (see
  `Requests that meet`_).

The read streams of the ingress play no part. An ingress reads at most three
copies from its buffer at once, and the fast path has a crossbar stream of its
own, so a frame to an idle egress is never held up by stored traffic of its
ingress.

Frame handling
--------------

Forwarding
~~~~~~~~~~

Every received frame gets one forwarding decision, a map of egress ports
including the CPU. It is computed in this order:

1. The frame's VLAN is the VID of its tag (TPID 0x8100). An untagged frame,
   or one tagged with VID 0, takes the ingress port VID (``PORT_VID``).
2. If the ingress port is not a member of the VLAN, the frame is dropped and
   counted as ``CNT_DROP_VLAN``.
3. A unicast DA found in the unicast table gives its port. A unicast DA that is
   not found floods when ``uc_miss_flood`` is set and goes to the CPU when
   ``uc_miss_cpu`` is set. Broadcast floods, and goes to the CPU as well when
   ``bcast_cpu`` is set. An IPv4 frame to an IPv4 multicast DA
   (01:00:5E:00:00:00 to 01:00:5E:7F:FF:FF) whose VID and whole destination
   group are in the multicast table gives the entry's port map. Any other
   group DA is a multicast miss, which floods when ``mc_miss_flood`` is set and
   goes to the CPU when ``mc_miss_cpu`` is set.
4. The map is masked with the VLAN member map and the ingress port is removed.
   A copy for the CPU from step 3 therefore needs the CPU to be a member of the
   VLAN.
5. An IGMP frame (IPv4 protocol 2) goes to the CPU alone when ``igmp_trap`` is
   set.
6. A PTPv2 event message is forwarded, copied to the CPU or sent to the CPU
   alone, as ``ptp_mode`` selects. Steps 5 and 6 do not depend on VLAN
   membership of the CPU.

Flooding means every port that is a member of the VLAN, the CPU included when
it is a member (as it is of the default VLAN 1). The bits ``bcast_cpu``,
``uc_miss_cpu`` and ``mc_miss_cpu`` add a CPU copy when flooding is off, and
like every copy of step 3 it is kept only when the CPU is a member of the VLAN.
Either way the CPU copy takes the CPU VOQ
of its ingress and is limited by ``CPU_PAGE_LIMIT``, so a CPU that stops
reading never holds up the other queues. The CPU queue can hold up to
``CPU_PAGE_LIMIT`` - 1 pages plus those of the copy that reaches the limit. It
alone never takes the room that admission needs as long as that sum, plus the
pages reserved for a frame of the ingress MTU, is at most the pages of a
buffer (64, or 8 in the proof build). With 1,518-byte
frames and MTU that is true of every limit up to 53. With MTU 9,216 (37 pages)
and CPU copies of three pages, the limit must be 25 or less.
The fields used are parsed from the first 48 bytes of the frame. A field that
lies further in (an IPv4 header with options pushing the UDP header past byte
47, for instance) is not seen, and the frame is treated as if that field were
absent. An IPv4 header must have version 4 and a header length of at least
five words. A PTPv2 event message is one whose messageType (the low four bits
of its first byte) is 0 to 3, sent either with EtherType 0x88F7 or in UDP to
destination port 319.

A source address is learned only from a frame that passes step 2 (see
`Learning and aging`_). The CPU receives at most one copy of a frame, and its
header carries the reason (``tg_cpu_reason_e``) of the last step that put the
CPU into the map. A PTP event message copied to the CPU by step 6 therefore
carries the PTP reason even when step 3 had already flooded it to the CPU.

At 10G the decision can be taken twice. An early decision from the first 16
frame bytes drives the copies that cut through, and the final decision from the
first 48 bytes follows. Copies launched outside the final map are stomped and
counted as ``CNT_DECISION_STOMP`` at the ingress, and copies that the final map
adds are sent from the buffer. A launched copy outside the final map whose /S/
has not been taken when the final decision comes may be discarded instead of
stomped. It counts in ``CNT_DECISION_STOMP`` either way. Every frame takes the
early decision at 10G, frames to 01:00:5E:00:00:xx included (224.0.0.0/24, but
also groups such as 239.0.0.x and 224.0.0.107 that share those MAC addresses).
When the third word shows an IGMP frame to be trapped, the copies already
launched are stomped, so at 10G an IGMP report sent to an installed group is
stomped on that group's ports and reaches the CPU. At 25G the final decision is
the only one.

A 10G frame to an IPv4 group forwards early on the union of the port maps of
all multicast entries of its VID that share the group's low 23 bits (normally
one entry). At most eight groups of one VID may share their low 23 bits in the
table buckets, besides the stash.

VLAN handling
~~~~~~~~~~~~~

Each VLAN entry holds a member map and an untag map. A tagged frame leaves an
Ethernet egress whose untag bit is set with its tag removed. The switch never
adds a tag, so an untagged frame leaves untagged everywhere. A frame shortened
by untagging below 60 bytes, counting the trailer when there is one, gets zero
bytes added before the trailer until it reaches 60, so it never leaves shorter
than 64 bytes.

After the block reset VLAN 1 has every port and the CPU as members, and every
bit of its untag map set. Every other VLAN has no members.

Order
~~~~~

Frames keep their arrival order per ingress port, egress port and class. The
class is the DA's: a frame with a group DA is multicast, any other frame is
unicast, also when it floods. Frames of different classes, or from different
ingress ports, may overtake each other.

Loss
~~~~

No backpressure reaches the wire. A frame that a running port receives is
dropped only for the reasons below, and each such drop is counted. A port that
is stopped (see `Port enable and soft reset`_) or not yet initialized ignores
what it receives and counts nothing, apart from a frame in progress when it
stops, which is counted as a code error.

.. list-table::
   :header-rows: 1

   * - event
     - copies already on the wire
     - copies still buffered
     - counter
   * - bad FCS, runt, oversize, code error
     - stomped
     - dropped
     - ingress, by reason
   * - no buffer at SOF (admission)
     - kept
     - dropped
     - ``CNT_DROP_ADMISSION``, ingress
   * - ingress not a VLAN member
     - none
     - dropped
     - ``CNT_DROP_VLAN``, ingress
   * - 10G final decision differs from the early one
     - stomped when outside the final map, or discarded when its /S/ has not
       been taken
     - missing copies sent from the buffer
     - ``CNT_DECISION_STOMP``, ingress
   * - CPU copies of an ingress over ``CPU_PAGE_LIMIT``
     - none
     - CPU copy dropped
     - ``CNT_DROP_CPU_LIMIT``, ingress
   * - ingress stopped (disabled or in soft reset)
     - stomped, for the frame in progress
     - dropped at the queue heads, also after the restart
     - ``CNT_DROP_CODE`` for the frame in progress, ``CNT_DROP_DISABLED`` for
       stored copies, ingress
   * - egress stopped
     - cut short and stomped when the /S/ has left, otherwise discarded at
       the egress
     - dropped at the queue head if queued before the egress restarts
     - ``CNT_TX_STOMPED`` and ``CNT_DROP_STOPPED``, egress, and
       ``CNT_DROP_DISABLED``, ingress
   * - SA lookup not served, learn or event queue full
     - frame unaffected
     - frame unaffected
     - ``SA_DROPS``, ``LEARN_DROPS``, ``EVENT_DROPS``
   * - CPU packet malformed, or cut by a stop of the CPU port
     - none
     - dropped
     - ``INJECT_DROPS``

A buffer admits a frame at its SOF and reserves room for a frame of the ingress
MTU, so a frame once admitted is never cut short by the buffer. Each ingress has
its own 64 pages of 256 bytes, and a frame of L bytes takes ceil((L + 16) / 256)
of them, whichever lane its /S/ and /T/ are in.

A page is free again for admission once it has been written and no copy still
needs it. While no copy of a frame is queued, its pages go back as they are
written. A copy read from the buffer by one stream alone, with no other copy of
its frame left, gives each page but the frame's first and last back two cycles
after it starts to read the next page. The first and last pages, and every page
of a frame that other copies still need, go back one a cycle from three cycles
after the frame's last read ends (or its writing, when no copy was queued),
later while other pages go back ahead of them. The reads are not seen at the
pins and end before the copy's /T/, so admission may go either way from the
frame's end at the receive pins until 128 cycles after the /T/ of its last
copy.

Service bound
~~~~~~~~~~~~~

A copy that waits in a buffer for its egress is granted within a bounded
number of rounds, whatever the other traffic of its ingress and egress. Each
ingress reads its buffer on at most three crossbar streams at once, at no more
than 37.5 Gb/s, and has a fourth stream for the fast path alone. Each ingress
also watches one of its requesting copies at a time, taken in turn over its
unicast and multicast copies to each Ethernet egress, until that copy is
granted or its request is withdrawn. A round of an
ingress is a cycle in which it starts to watch a copy. A watched copy that has
waited ``A`` cycles (128, or 8 in the 4-port build) gets the next free stream
of its ingress and the budget for its speed reserved for it. While the
reservation holds and the copy fits the budget, the ingress's other copies may
not take the last free read stream. The fast path is never held back by a
reservation. A reservation holds at most one read stream and ends with the
copy's grant, so it delays the other copies of its ingress by no more than the
bound below.

A copy waits from the cycle after the arbiter first sees its request until its
grant. The wait ends without a grant when the request is withdrawn or either
port stops. With ``P`` Ethernet ports and ``N = P + 1`` crossbar ports, a
waiting copy to an Ethernet egress is granted

* within ``2P`` rounds of its ingress, its own round included, and
* once its reservation holds a stream and the budget, after at most ``N``
  grants of its egress to other ingresses, fast path included.

.. list-table::
   :header-rows: 1

   * - bound
     - 32-port build
     - 4-port build
   * - rounds of the ingress
     - 64
     - 8
   * - grants of the egress to other ingresses, once reserved
     - 33
     - 5

In cycles, with ``X`` the longest time from any grant to the release of its
stream, a copy is granted within ``2P (A + X + N (X + N (2N + 8)))``
cycles. A stream can carry further copies of the same queue without a grant
while it has read fewer than 64 words, and it is released in the cycle its last
word enters the crossbar. A grant whose copy was dropped at its queue head
after the request (a bad frame or a stopped port) starts a stream that sends
no word and is released no sooner than two cycles after the grant reaches the
ingress (``arb_ibm_grant``). A grant can be made while the copy ahead of it at
the egress still ends, and it then waits for that copy's last words, at most
four. With frames of up to 1,518 bytes, ``X`` is 1,549 cycles, the time to
send those four words, 63 words and a full-size copy at the slowest read rate a
stream is guaranteed (a 25G ingress to a 10G egress, about 0.105 words a
cycle).

A copy to the CPU egress is read like a copy to a 10G egress. Its stream is
charged 10G of the read budget and takes its turn at the crossbar input with
the other streams of its ingress, so ``X`` holds for it as well. Its grant
also waits for room for the whole frame in the CPU egress FIFO (``F``, 640
words), which only the CPU frees. Such a copy is never watched. Instead, a CPU
copy that has waited ``A`` cycles claims the CPU egress. One claim stands at a
time, taken in turn over the ingresses whose CPU copy has waited that long,
and it ends with the copy's grant or when its request is withdrawn. While the
claim stands, no other ingress asks for the CPU egress. While the claimed
frame also fits the FIFO, its ingress keeps a free read stream and 10G of
budget for it, as for a reservation. When the reservation and the claim of one
ingress both wait for a stream, the one made first takes the first stream that
frees, and one that holds its stream keeps it. The claim holds nothing while
its frame does not fit, so a CPU that holds ``m_axis_tready`` low still holds
up only the copies to the CPU.

While the CPU holds ``m_axis_tready`` high, a waiting copy to the CPU egress
is granted

* after at most ``N - 1`` claims by other ingresses, once it has waited ``A``
  cycles, and
* within ``A + N (2X + 2F + 24)`` cycles.

A claim lasts at most ``2X + 2F + 24`` cycles. That is ``X`` for the copy
already granted at the CPU egress to be sent, ``2F`` for the FIFO to empty (a
beat leaves every cycle, and at most one event message goes between two frames
of at least five words), ``X`` for a stream of the ingress to free, and 24
cycles for the hold of the CPU egress after a release, the request pipeline
and the handover of the claim. With frames of up to 1,518 bytes the bounds
are as follows.

.. list-table::
   :header-rows: 1

   * - build
     - copy to an Ethernet egress
     - copy to the CPU egress
   * - 32-port
     - 8,536,320
     - 145,394
   * - 8-port
     - 283,584
     - 39,746
   * - 4-port
     - 78,016
     - 22,018

These are the worst cases of the arguments in the design document, far above a
usual wait. CPU copies are dropped at enqueue once the ingress's CPU queue
holds ``CPU_PAGE_LIMIT`` pages (see `Loss`_).

The arbiter's ports carry what a checker needs: the request
(``ibm_arb_req[i].uc_req[e]`` or ``mc_req[e]``), the grant
(``arb_ibm_grant[i]`` with ``valid`` set, ``fast`` clear, bit ``e`` of
``port_map`` set and ``mc`` giving the class) and, inside ``tg_arbiter``, the
round (``watch_start[i]``), the watched copy (``watch_valid_q[i]``,
``reserve_map_q[i]``, ``reserve_multicast_q[i]``) and its reservation
(``reserve_valid_q[i]``, and ``reserve_ready[i]`` once it holds a stream and
the budget). For the CPU egress they carry the age (``cpu_aged[i]`` while the
CPU copy of ingress ``i`` has waited ``A`` cycles) and the claim
(``cpu_claim_start`` in the cycle a claim is taken, then ``cpu_claim_q[i]``).
The reservation holds them from the cycle after the copy's request first passes
the request mask with the reservation in force (a free read stream and the
budget for its speed, beside those of a claim that goes first), and
``reserve_ready[i]`` is set from that cycle until the reservation ends. Only a
change of the speed settings can take the budget back earlier
(``reserve_ready[i]`` falls), and the count of grants to other ingresses then
starts again when it rises.

Learning and aging
~~~~~~~~~~~~~~~~~~

The switch learns source addresses in hardware. A frame teaches its source
address when all of these hold:

* learning is on for the ingress port (``PORT_CFG[5]`` in the receive settings
  the frame started with);
* the frame is good, with no FCS error, runt, oversize or code error, and was
  not cut by a stop of its port;
* the ingress port is a member of the frame's VLAN (step 2 of `Forwarding`_);
* the source address is neither a group address (bit 0 of its first byte set)
  nor all zero.

Frames from the CPU never teach. A frame that is dropped later, at admission or
because its map is empty, still teaches. The source address is looked up with
the frame's VID, and the outcome depends on what is found:

.. list-table::
   :header-rows: 1
   :widths: 36 40 24

   * - found
     - change
     - event
   * - nothing
     - a dynamic entry on the ingress port with its hit bit set
     - learned
   * - nothing, and no place for it
     - none, the table is unchanged
     - table full
   * - a dynamic entry on another port
     - the entry moves to the ingress port and its hit bit is set
     - moved
   * - a dynamic entry on the ingress port, hit bit clear
     - the hit bit is set (a refresh)
     - none
   * - a dynamic entry on the ingress port, hit bit set
     - none
     - none
   * - a static entry
     - none, its port and hit bit stay as the CPU wrote them
     - none

A learn request is made once the frame has ended good. The requests of all
ports enter one learn queue, which takes at most one request a cycle, and the
update engine applies them in the order they entered it. Learning loses no
request while new source addresses arrive at most one every three cycles
summed over all ports (107 million a second) and no table command, aging
visit or cuckoo walk is running. A request that changes the table holds the
update engine for two cycles, so the engine peaks at one every two cycles,
and a request that changes nothing holds it for one. This is far below
the 3.7 new addresses a cycle that 32 ports of 64-byte frames could offer, but
at the lossless rate the whole unicast table (8,192 entries) fills in 24,576
cycles (76 us), so a faster sustained stream of new addresses is a flood that
the table could not hold anyway.

Frames that start before the change may still see the old entry. Every change
is made in every table copy before its event message is queued, so a frame
that starts after the event has been taken on ``m_axis`` sees the new entry.
Two frames with the same new source address close together both ask, and the
second finds the entry learned by the first, so the CPU sees one learned
event. A request is lost when the source lookup is not served within four
cycles, which only DA lookups of the same table copy can cause (``SA_DROPS``),
or when it arrives at its port's slot of the learn queue while the slot still
holds an earlier request of that port that the queue has not yet taken
(``LEARN_DROPS``). The queue takes a slot's request round-robin over the
ports while it has room, and it drains at the engine's rate, so
``LEARN_DROPS`` counts only while new addresses arrive faster than the engine
writes them. No event is sent for a lost request, and the next frame from the
address asks again.

A table command, an aging visit and a learn that needs a cuckoo walk are run
one at a time, and each is atomic. While one of them waits or runs, no new
learn request is started, and it starts only once the learns started before
it are in every table copy. On one entry a command or a visit is therefore
applied after every learn request started before it and before every one
started after it. Which requests those are depends on the timing of the learn
queue, so the order of a learn and a command on the same entry is free (see
`Requests that meet`_).

The aging sweep visits the unicast table row by row. It ticks every 16 x
``AGING_PERIOD`` cycles and visits one slot per tick, in the order of the
entry index: slots 0 to 1,279 are the buckets of way 0, slots 1,280 to 2,559
those of way 1, slots 2,560 to 2,567 the stash entries, and slots 2,568 to
4,095 visit nothing. A whole pass therefore takes ``AGING_PERIOD`` x 65,536
cycles when no tick is lost. The slot of an entry is its index divided by 4 for the buckets and
2,560 plus the stash slot for the stash (see `Format and capacity`_). A visit
is made after any table command that is waiting but ahead of learn requests,
once the learn requests already started are in every copy. Visits that fall
due while the engine is busy are kept in order, up to 15 of them, so a busy
engine delays the sweep but does not skip a slot. A tick that finds 15 visits
owed is lost, and the next visit still takes the slot after the last one
visited or owed. Learning delays a visit by
at most the few cycles the started requests take, so only table commands and
cuckoo walks can make visits wait behind each other. At each visit every
dynamic entry of the slot whose hit bit is set has it cleared, and every
dynamic entry whose hit bit is already clear is deleted with an aged event.
Static entries and multicast entries never age. A dynamic entry is therefore
deleted at the second visit after the last frame that refreshed it, between
one and two passes later. The
ticks start when ``STATUS.init_done`` is set. A period of 0 stops the ticks,
and a later nonzero period starts counting again from its write while the
sweep goes on from the slot it had reached.

An entry inserted by the CPU, static or dynamic, starts with its hit bit set.
``TBL_OP_FLUSH_DYNAMIC`` deletes every dynamic unicast entry without events.

Timestamps
----------

Time base
~~~~~~~~~

The time of day has 48-bit seconds, 32-bit nanoseconds and a 32-bit fraction of
a nanosecond. Each cycle it advances by the increment, ``TB_INCR_NS`` plus
``TB_INCR_FRAC`` x 2\ :sup:`-32` ns, and the nanoseconds wrap into the seconds
at 10\ :sup:`9`. A free-running time advances by the same increment and is
never stepped or adjusted, so residence times are unaffected by a step or an
adjust.

Cycles are numbered as the testbench samples them: a signal is high in cycle
``n`` when it is high at the clock edge that ends cycle ``n``, and a register
loaded at that edge shows its new value in cycle ``n + 1``.

Let ``r`` be the first cycle in which ``rst_n`` is high. The logic leaves reset
in cycle ``r + 2``, and in that cycle the time of day and the free-running time
are both exactly zero. With ``F(n)`` a count of 2\ :sup:`-32` ns, ``F(r + 2)``
is 0 and ``F(n) = F(n - 1) + I(n)``, where ``I(n)`` is the increment in force
for cycle ``n`` in 2\ :sup:`-32` ns. Then:

* the free-running time of cycle ``n`` is ``floor(F(n) / 2^16) mod 2^48`` in
  units of 2\ :sup:`-16` ns;
* without steps or adjusts, the time of day of cycle ``n`` is ``F(n)`` split
  into seconds, nanoseconds and fraction, with ``F(n) mod 2^32`` as the
  fraction;
* a timestamp carries the top 16 bits of the fraction, truncated.

Every port, the ingress and departure stamps, the snapshot and the 1PPS capture
use the time of day and free-running time of the current cycle, exactly as
above. The time base runs ahead of its distribution registers by their depth,
so no port sees the time late.

Step, adjust and increment
~~~~~~~~~~~~~~~~~~~~~~~~~~

A register write is timed from its write cycle ``w``, the cycle in which the
later of its address and data handshakes completes at the AXI4-Lite pins (the
cycle of both when they complete together). The register takes the data at the
end of cycle ``w + 1``, and ``s_axil_bvalid`` is first high in cycle ``w + 2``.

A step, an adjust and an increment change all act on the time of cycle
``w + 8``. The time of cycle ``w + 7`` is not affected.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - write
     - effect
   * - ``TB_CTRL[1]``, step
     - the time of day of cycle ``w + 8`` is ``TB_SEC_HI``:``TB_SEC_LO``
       seconds and ``TB_NS`` nanoseconds with a zero fraction, and counting
       goes on from there. A step to 10\ :sup:`9` ns or more is ignored.
   * - ``TB_CTRL[2]``, adjust
     - the time of day of cycle ``w + 8`` is that of cycle ``w + 7``, plus
       ``I(w + 8)``, plus ``TB_ADJUST_NS`` as a signed count of nanoseconds,
       carrying into or borrowing from the seconds. An offset of 10\ :sup:`9`
       ns or more either way is ignored.
   * - ``TB_INCR_NS`` or ``TB_INCR_FRAC``
     - ``I(n)`` takes the new value for every ``n`` from ``w + 8`` on, for the
       time of day and the free-running time alike. The two registers are
       separate writes, each timed from its own write cycle.
   * - ``TB_CTRL[0]``, snapshot
     - ``TB_SEC_LO``, ``TB_SEC_HI``, ``TB_NS`` and ``TB_FRAC`` read back the
       time of day of cycle ``w + 1``, with the whole 32-bit fraction.

A step or adjust uses the argument registers as they stand when ``TB_CTRL`` is
written, so the arguments are written first. For example, a step written with
``w = 1000`` to 5 s and 999,999,998 ns at the reset increment gives
5.999999998 s in cycle 1008, 6.000000001103 s in cycle 1009 (the first cycle
of second 6) and 6.000000004206 s in cycle 1010.

1PPS
~~~~

A rising edge of ``pps_in`` is a cycle ``c`` in which ``pps_in`` is high while
it was low in cycle ``c - 1``, with ``c - 1`` no earlier than ``r + 2``. A
level that is already high when reset ends is therefore not an edge. The input
passes a two-flop synchronizer, and the capture takes those two cycles back
out: ``TB_PPS_SEC_*``, ``TB_PPS_NS`` and ``TB_PPS_FRAC`` hold the time of day
of cycle ``c`` with the whole fraction. They and the capture-valid bit
(``TB_PPS_CTRL[1]``) show the new capture from cycle ``c + 4``. A later edge
overwrites the capture.

A cycle ``m`` starts a second when its seconds are one more than those of cycle
``m - 1`` because the nanoseconds passed 10\ :sup:`9`, by counting or by a
positive adjust. A step never starts a second, even one that lands on 0 ns,
and neither does a negative adjust. When ``TB_PPS_CTRL[0]`` is set in cycle
``m - 1``, ``pps_out`` rises in cycle ``m`` and stays high for ``W`` cycles,
``m`` to ``m + W - 1``, where ``W`` is ``TB_PPS_CTRL[31:16]`` in cycle ``m - 1``
(1 for 0). A second that starts during a pulse starts a new pulse there. A
write of ``TB_PPS_CTRL`` with write cycle ``w`` is in force from cycle
``w + 2``, so clearing the enable takes ``pps_out`` low from cycle ``w + 3``,
ending a pulse early. ``pps_out`` is low in reset and until enabled.

Ingress stamp
~~~~~~~~~~~~~

Every frame is stamped at SOF. The stamp is the time of cycle 0, plus eight
byte times at the ingress speed when /S/ was in lane 8, plus the ingress
``PORT_RX_COMP``. Eight byte times are 6.4 ns at 10G and 2.56 ns at 25G,
added as 419,430 and 167,772 units of 2\ :sup:`-16` ns. The same offsets are
added to the time of day and to the free-running time.

Compensation registers hold unsigned nanoseconds in bits ``[31:16]`` and
2\ :sup:`-16` ns in bits ``[15:0]``.

Departure stamp
~~~~~~~~~~~~~~~

The departure stamp is the time of the strobe cycle that takes the /S/ word,
plus eight byte times at the speed of the copy's transmit set when /S/ is in
lane 8, plus the egress ``PORT_TX_COMP``. This differs from the wire only for a
copy whose /S/ strobe is in cycle ``w + 6`` of a speed ``COMMIT``.

Trailer
~~~~~~~

An egress port can add a 12-byte timestamp trailer (``PORT_CFG`` trailer). In
append mode the frame keeps its original FCS as payload, the trailer follows,
and a new FCS closes the frame, which grows by 16 bytes. In replace mode the
original FCS is removed and the trailer and a new FCS take its place, so the
frame grows by 12 bytes. Fields are in network byte order:

.. list-table::
   :header-rows: 1

   * - bytes
     - field
   * - 0 to 3
     - ingress stamp, seconds (low 32 bits)
   * - 4 to 7
     - ingress stamp, nanoseconds
   * - 8 to 9
     - ingress stamp, fraction in 2\ :sup:`-16` ns
   * - 10
     - ``DEVICE_ID``
   * - 11
     - ingress port

PTP transparent clock
~~~~~~~~~~~~~~~~~~~~~

With PTP correction on at the egress, the egress acts as a one-step transparent
clock for PTPv2 event messages over Ethernet (EtherType 0x88F7) and over
UDP/IPv4 (destination port 319), untagged or with one VLAN tag. A message is an
event message when its versionPTP is 2 and its messageType is 0 to 3. The
egress finds these fields itself, and corrects a message only when its
correctionField ends within the first 64 bytes of the frame as received and
before its FCS, which holds for IPv4 headers of up to six words untagged and
five tagged.

The residence time is the departure free-running stamp minus the ingress
free-running stamp, in 2\ :sup:`-16` ns, modulo 2\ :sup:`48`. It is added to
the 64-bit correctionField. For UDP/IPv4 a nonzero UDP checksum is updated
incrementally so that it stays correct, and a zero checksum stays zero. The
IPv4 header and the rest of the message are not changed.

An egress may untag, correct and add a trailer to the same frame. Untagging
comes first, the trailer last, and the FCS is computed over the result.

CPU port
--------

Inject stream
~~~~~~~~~~~~~

A frame from the CPU is one AXI4-Stream packet: a header beat, then the frame
bytes without FCS, byte 0 in ``tdata[7:0]`` of the second beat, every beat
full except the last, and ``tlast`` on the last beat. The switch appends the
FCS. Only the ``s_axis_tkeep`` bit of the frame's last byte is read, on a
``tlast`` beat that holds it: when it is clear the packet ends before its
length and is dropped. Other ``tkeep`` bits are ignored.

.. list-table:: Inject header beat
   :header-rows: 1

   * - bits
     - field
   * - ``[13:0]``
     - frame length in bytes, FCS excluded, 60 to 9,212
   * - ``[64+N:64]``
     - destination port map
   * - other
     - zero

The frame goes to exactly the Ethernet ports in its map, and the CPU bit of the
map is ignored. It is not looked up, filtered by VLAN or learned from, and it
leaves unchanged apart from the egress's trailer and PTP correction. CPU frames
are always stored whole before they are sent, and each is stamped in the cycle
its header beat is taken, with no compensation. After a header beat
``s_axis_tready`` is held low until the CPU port's buffer has room for the
whole frame, so the CPU is held back and nothing is dropped for lack of room.
``s_axis_tready`` is also low for a few cycles after each packet.

The header length decides the frame. A packet that ends before that length is
dropped, and beats past it are taken and discarded up to ``tlast``. A header
beat with ``tlast`` set, or with a length outside 60 to 9,212 bytes, is
dropped with the rest of its packet, and so is one whose frame needs more pages
than a buffer holds (a length over 2,028 bytes in the proof build). Each dropped packet counts once in
``INJECT_DROPS``.

Receive stream
~~~~~~~~~~~~~~

Frames and event messages for the CPU leave on ``m_axis``. A frame is a header
beat followed by the frame bytes without FCS, ``tlast`` on the last beat. Only
whole good frames reach the CPU. Frames to the CPU are sent as received: they
are never untagged, corrected or given a trailer, and the CPU's untag bit and
the CPU port's transmit settings are not used. The header gives the VID.

.. list-table:: Receive header beat
   :header-rows: 1

   * - bits
     - field
   * - ``[3:0]``
     - reason (``tg_cpu_reason_e``)
   * - ``[13:8]``
     - ingress port
   * - ``[27:16]``
     - VID
   * - ``[45:32]``
     - frame length in bytes, FCS excluded
   * - ``[79:48]``
     - ingress stamp, seconds (low 32 bits)
   * - ``[111:80]``
     - ingress stamp, nanoseconds
   * - ``[127:112]``
     - ingress stamp, fraction in 2\ :sup:`-16` ns
   * - other
     - zero

.. list-table:: Reasons
   :header-rows: 1

   * - code
     - name
     - cause
   * - 1
     - ``CPU_REASON_UC_MISS``
     - unicast DA not found, flooded to the CPU as a VLAN member or sent by
       ``uc_miss_cpu``
   * - 2
     - ``CPU_REASON_MC_MISS``
     - multicast miss, flooded to the CPU as a VLAN member or sent by
       ``mc_miss_cpu``
   * - 3
     - ``CPU_REASON_BCAST``
     - broadcast, flooded to the CPU as a VLAN member or sent by
       ``bcast_cpu``
   * - 4
     - ``CPU_REASON_IGMP``
     - IGMP trap
   * - 5
     - ``CPU_REASON_PTP``
     - PTP copy or redirect
   * - 6
     - ``CPU_REASON_TABLE``
     - the CPU is the port of the unicast entry or in the multicast entry's map
   * - 7
     - ``CPU_REASON_INJECT``
     - not sent, since injected frames never go to the CPU

Learned, moved, aged and table-full events reach the CPU as event messages.
An event message is a single beat with ``tlast`` set, ``tkeep`` all ones and
bit 127 set:

.. list-table:: Event message
   :header-rows: 1

   * - bits
     - field
   * - ``[2:0]``
     - kind: 1 learned, 2 moved, 3 aged, 4 table full
   * - ``[14:3]``
     - VID
   * - ``[62:15]``
     - MAC address, first byte on the wire in ``[62:55]``
   * - ``[68:63]``
     - port: the ingress port for learned, moved and table full, the entry's
       port for aged
   * - ``[74:69]``
     - the entry's old port for moved, the same as ``[68:63]`` otherwise
   * - ``[127]``
     - 1
   * - other
     - zero

Bit 127 of a frame's header beat is the top bit of the stamp fraction and can
be set, but a header beat never has ``tlast``, so a beat that follows a
``tlast`` is an event exactly when it has ``tlast`` set itself.

The events are queued in the order the update engine makes them. The queue
holds eight, and an event that finds it full, or finds the CPU port stopped, is
dropped and counted in ``EVENT_DROPS``. Events already queued when the CPU
port stops are still delivered. Events travel between frames and never inside one. When both
wait, the stream alternates between one event and one frame. A CPU that stops
reading holds only its own copies and events while ``CPU_PAGE_LIMIT`` meets
the condition under `Forwarding`_. Other traffic keeps its latency and rate,
and CPU copies beyond the page limit are dropped and counted.

Register bus
------------

The AXI4-Lite slave takes one write and one read at a time. A write's address
and data may arrive in either order. Every mapped word address answers OKAY and
every other address, unaligned ones included, answers SLVERR, with read data 0
and no effect for a write. Byte strobes are honoured, so a write changes only
the bytes whose ``wstrb`` bit is set. A write of ``COMMIT``, ``TB_CTRL`` or
``TBL_CMD`` acts only when ``wstrb[0]`` is set. Fields that are read-only, and
the bits of a register that no field uses, ignore writes and read as 0.
Write-only registers read as 0. A read of a plain register whose address
handshake is in cycle ``a`` returns the value the register holds in cycle ``a +
1``, with ``s_axil_rvalid`` first high in cycle ``a + 3``. Counters answer a
few cycles later.

Registers
~~~~~~~~~

All registers are 32 bits wide. Reset values are given in parentheses.

.. list-table:: Global registers
   :header-rows: 1
   :widths: 10 22 8 60

   * - address
     - register
     - access
     - fields
   * - 0x0000
     - ``VERSION``
     - RO
     - 0x54470100
   * - 0x0004
     - ``DEVICE_ID``
     - RW
     - ``[7:0]`` device ID, written into trailers (0)
   * - 0x0008
     - ``FORWARD_CTRL``
     - RW
     - ``[0]`` uc_miss_flood (1), ``[1]`` uc_miss_cpu (0), ``[2]`` mc_miss_flood
       (1), ``[3]`` mc_miss_cpu (0), ``[4]`` bcast_cpu (0), ``[5]`` igmp_trap
       (1), ``[7:6]`` ptp_mode: 0 forward, 1 copy to the CPU, 2 redirect to the
       CPU (0)
   * - 0x000C
     - ``CPU_PAGE_LIMIT``
     - RW
     - ``[6:0]`` a CPU copy is dropped at enqueue while the CPU queue of its
       ingress holds this many pages or more (32)
   * - 0x0010
     - ``AGING_PERIOD``
     - RW
     - ``[31:0]`` aging pass every value x 65,536 cycles, 0 stops aging
       (1,475,000, about 300 s)
   * - 0x0014
     - ``STATUS``
     - RO
     - ``[0]`` init_done, ``[1]`` table command busy
   * - 0x0018
     - ``COMMIT``
     - WO
     - ``[0]`` write 1 to commit every port's shadow settings
   * - 0x001C
     - ``CUT_WORDS``
     - RW
     - ``[9:0]`` words, header included, written before a cut-through copy
       may be read from the buffer (3)
   * - 0x0020
     - ``SA_DROPS``
     - RO
     - ``[31:0]`` source lookups not served, wrapping (0)
   * - 0x0024
     - ``LEARN_DROPS``
     - RO
     - ``[31:0]`` learn requests dropped, wrapping (0)
   * - 0x0028
     - ``EVENT_DROPS``
     - RO
     - ``[31:0]`` CPU event messages dropped, wrapping (0)
   * - 0x002C
     - ``INJECT_DROPS``
     - RO
     - ``[31:0]`` packets from the CPU dropped, wrapping (0)

.. list-table:: Time-base registers
   :header-rows: 1
   :widths: 10 22 8 60

   * - address
     - register
     - access
     - fields
   * - 0x0100
     - ``TB_CTRL``
     - WO
     - ``[0]`` snapshot the time of day into the read side of ``TB_SEC_LO``,
       ``TB_SEC_HI``, ``TB_NS`` and ``TB_FRAC``, ``[1]`` step the time of day
       to the write side of ``TB_SEC_HI``:``TB_SEC_LO`` and ``TB_NS``, ``[2]``
       adjust by ``TB_ADJUST_NS``
   * - 0x0104
     - ``TB_SEC_LO``
     - RW
     - write: step seconds ``[31:0]``, read: snapshot seconds ``[31:0]``
   * - 0x0108
     - ``TB_SEC_HI``
     - RW
     - write: step seconds ``[47:32]`` in ``[15:0]``, read: snapshot
   * - 0x010C
     - ``TB_NS``
     - RW
     - write: step nanoseconds, read: snapshot nanoseconds
   * - 0x0110
     - ``TB_FRAC``
     - RO
     - snapshot fraction in 2\ :sup:`-32` ns
   * - 0x0114
     - ``TB_ADJUST_NS``
     - RW
     - ``[31:0]`` signed offset in ns (0)
   * - 0x0118
     - ``TB_INCR_NS``
     - RW
     - ``[7:0]`` whole ns per cycle (3)
   * - 0x011C
     - ``TB_INCR_FRAC``
     - RW
     - ``[31:0]`` fraction of a ns per cycle in 2\ :sup:`-32` ns (0x1A6031A6)
   * - 0x0120
     - ``TB_PPS_CTRL``
     - RW
     - ``[0]`` 1PPS output enable (0), ``[1]`` capture valid, read only, write 1
       to clear, ``[31:16]`` output pulse width in cycles, 0 for one (0)
   * - 0x0124
     - ``TB_PPS_SEC_LO``
     - RO
     - seconds ``[31:0]`` of the last 1PPS input edge
   * - 0x0128
     - ``TB_PPS_SEC_HI``
     - RO
     - seconds ``[47:32]`` in ``[15:0]``
   * - 0x012C
     - ``TB_PPS_NS``
     - RO
     - nanoseconds
   * - 0x0130
     - ``TB_PPS_FRAC``
     - RO
     - fraction in 2\ :sup:`-32` ns

The reset increment, 3 ns plus 0x1A6031A6 x 2\ :sup:`-32` ns, is 3.103030303
ns, the clock period.

.. list-table:: Table command registers
   :header-rows: 1
   :widths: 10 22 8 60

   * - address
     - register
     - access
     - fields
   * - 0x0200
     - ``TBL_CMD``
     - WO
     - ``[3:0]`` operation (``tg_tbl_op_e``), ``[5:4]`` table (0 unicast, 1
       multicast, 2 VLAN), ``[8]`` static. A write starts the command and is
       ignored while a command is busy.
   * - 0x0204
     - ``TBL_STATUS``
     - RO
     - ``[0]`` busy, ``[1]`` done, cleared when the next command starts,
       ``[4:2]`` status (``tg_tbl_status_e``), ``[8]`` entry valid, ``[9]``
       hit, ``[10]`` static
   * - 0x0208
     - ``TBL_VID``
     - RW
     - ``[11:0]`` VID
   * - 0x020C
     - ``TBL_KEY_LO``
     - RW
     - MAC ``[31:0]``, or the IPv4 group
   * - 0x0210
     - ``TBL_KEY_HI``
     - RW
     - MAC ``[47:32]`` in ``[15:0]``
   * - 0x0214
     - ``TBL_MAP_LO``
     - RW
     - port map ``[31:0]``: multicast map or VLAN members
   * - 0x0218
     - ``TBL_MAP_HI``
     - RW
     - ``[0]`` port map bit 32
   * - 0x021C
     - ``TBL_UNTAG_LO``
     - RW
     - VLAN untag map ``[31:0]``
   * - 0x0220
     - ``TBL_UNTAG_HI``
     - RW
     - ``[0]`` untag map bit 32
   * - 0x0224
     - ``TBL_PORT``
     - RW
     - ``[5:0]`` unicast port
   * - 0x0228
     - ``TBL_INDEX``
     - RW
     - ``[13:0]`` entry index

A MAC address is a 48-bit number with its first byte on the wire in bits
``[47:40]``, so 01:02:03:04:05:06 is ``TBL_KEY_HI`` 0x0102 and ``TBL_KEY_LO``
0x03040506. An IPv4 group is written the same way (224.1.2.3 is 0xE0010203).

Per-port registers
~~~~~~~~~~~~~~~~~~

Port p, from 0 to N (the CPU), has a block of registers at 0x1000 + p x 0x40.
The shadowed registers are read back as written, not as committed.

.. list-table::
   :header-rows: 1
   :widths: 10 22 14 54

   * - offset
     - register
     - access
     - fields
   * - 0x00
     - ``PORT_CTRL``
     - RW, at once
     - ``[0]`` enable (1), ``[1]`` soft reset (0)
   * - 0x04
     - ``PORT_CFG``
     - RW, shadowed
     - ``[0]`` speed, 1 for 25G (1), ``[1]`` cut-through (1), ``[3:2]``
       trailer: 0 off, 1 append, 2 replace, 3 acts as 2 (0), ``[4]`` PTP
       correction (0),
       ``[5]`` learning (1)
   * - 0x08
     - ``PORT_MTU``
     - RW, shadowed
     - ``[13:0]`` largest frame in bytes, FCS included (1518). A write below
       64 sets 64 and a write above 9,216 sets 9,216.
   * - 0x0C
     - ``PORT_RX_COMP``
     - RW, shadowed
     - ``[31:16]`` ns, ``[15:0]`` 2\ :sup:`-16` ns (0)
   * - 0x10
     - ``PORT_TX_COMP``
     - RW, shadowed
     - ``[31:16]`` ns, ``[15:0]`` 2\ :sup:`-16` ns (0)
   * - 0x14
     - ``PORT_VID``
     - RW, shadowed
     - ``[11:0]`` VID of untagged and priority-tagged frames (1)
   * - 0x18
     - ``PORT_STATUS``
     - RO
     - ``[0]`` busy: the port is stopped, or a buffer still holds a copy queued
       for it, or received by it, before its last stop ended

A 1518-byte MTU admits an untagged frame of standard size. A tagged frame of
1522 bytes needs an MTU of 1522. ``PORT_RX_COMP`` and ``PORT_TX_COMP`` of the
CPU port are not used.

Counters
~~~~~~~~

Every port, the CPU included, has 25 counters of 64 bits at 0x4000 + p x
0x100 + c x 8, where c is the counter number (``tg_counter_e``). The low half
is at offset 0 and the high half at offset 4. Reading a low half latches the
high half of the same counter, and the next read of any high half returns the
latched value, so a 64-bit value is read as low half, then high half. Counters
start at zero after the block reset, are never cleared otherwise, and wrap at
2\ :sup:`64`. A value read holds every frame whose last byte crossed the
port's pins 64 cycles or more before the read was issued, and no frame whose
/S/ reached the pins after the read's response.

.. list-table::
   :header-rows: 1
   :widths: 6 28 66

   * - c
     - counter
     - counts
   * - 0
     - ``CNT_RX_FRAMES``
     - frames received, good and bad
   * - 1
     - ``CNT_RX_BYTES``
     - bytes of the frames received, FCS included. An oversize frame counts
       the MTU bytes it was cut to, and falls into the bin of that length. A
       frame cut by its port's stop counts the bytes received before the stop,
       and falls into the bin of that length.
   * - 2
     - ``CNT_TX_FRAMES``
     - frames sent, stomped ones included
   * - 3
     - ``CNT_TX_BYTES``
     - bytes of the frames sent, FCS and trailer included. A stomped copy
       that leaves in full counts all its bytes.
   * - 4 to 10
     - ``CNT_RX_64`` to ``CNT_RX_1519_MAX``
     - frames received of 64, 65 to 127, 128 to 255, 256 to 511, 512 to 1,023,
       1,024 to 1,518 and 1,519 bytes or more. Runts fall into no bin.
   * - 11
     - ``CNT_DROP_FCS``
     - frames received with a bad FCS and no other fault
   * - 12
     - ``CNT_DROP_RUNT``
     - runts received without a code error
   * - 13
     - ``CNT_DROP_OVERSIZE``
     - frames received longer than the MTU, without a code error
   * - 14
     - ``CNT_DROP_CODE``
     - frames received with a code error, and frames in progress when the
       port stopped
   * - 15
     - ``CNT_DROP_VLAN``
     - frames dropped because the ingress is not a VLAN member
   * - 16
     - ``CNT_DROP_ADMISSION``
     - frames that found no room in the ingress buffer
   * - 17
     - ``CNT_DROP_CPU_LIMIT``
     - CPU copies dropped at the CPU page limit
   * - 18
     - ``CNT_DROP_DISABLED``
     - copies dropped because their egress was disabled or in soft reset
   * - 19
     - ``CNT_TX_CUT``
     - frames sent cut-through: every copy granted on the fast path, held or
       not and also when its frame ended before its /S/, and every copy whose
       read from the buffer began before its frame had ended
   * - 20
     - ``CNT_TX_STORED``
     - every other frame sent
   * - 21
     - ``CNT_TX_STOMPED``
     - frames sent stomped
   * - 22
     - ``CNT_DECISION_STOMP``
     - copies stomped because the final decision left them out
   * - 23
     - ``CNT_SPEED_HOLD``
     - fast-path copies held from their launch cycle because their egress
       was committed to 25G while their frame came in at 10G (see `Speed
       changes`_). They are not dropped, and leave whole.
   * - 24
     - ``CNT_DROP_STOPPED``
     - copies discarded at the egress because it stopped before their /S/,
       and at the CPU port copies that arrive while it is stopped or that a
       stop cuts

The CPU port's receive counters (0, 1 and 4 to 14) stay at zero. Its transmit
counters count the frames delivered on ``m_axis``, with four bytes of FCS in
each length as on the other ports, and every such frame counts as stored.
Counters 15 to 18, 22 and 23 are kept at the ingress port of the frame, the CPU
port included, and counter 24 at the egress. At the CPU port counter 24 counts
the copies that arrive while it is stopped or that a stop cuts (see `Port
enable and soft reset`_).

Settings
--------

Per-port settings are written into a shadow set. A write of 1 to ``COMMIT``
copies every port's shadow set into the committed set in one cycle. Each side
of the port then takes the committed set at its next frame boundary: the
receive side (speed, cut-through, MTU, receive compensation, port VID,
learning) at the next SOF, the transmit side (speed, trailer, PTP correction,
transmit compensation) when its next frame departs. A frame in progress keeps
the settings it started with. A shadow write without a commit has no effect on
traffic.

A frame takes all of its receive settings in one cycle. When its /S/ word is
taken at the receive pins in cycle ``s``, the frame uses the committed set of
cycle ``s - 1`` for its stamp, its MTU, the VID of an untagged or VID 0
frame, learning, the speed of its forwarding decision, its admission and
whether it may be cut through, and keeps that set to its end. A ``COMMIT``
with write cycle ``w`` (see `Step, adjust and increment`_) is in the committed
set from cycle ``w + 2``, so a frame whose /S/ is in cycle ``w + 3`` or later
is received entirely with the new receive settings, and one whose /S/ is in
cycle ``w + 2`` or earlier entirely with the old ones.

A copy takes its transmit settings in one cycle too. When the strobe of its
egress that takes its /S/ falls in cycle ``t``, the copy leaves with the
committed transmit set of cycle ``t - 4`` (trailer mode, PTP correction,
transmit compensation and speed). So a ``COMMIT`` with write cycle ``w``
applies to every copy whose /S/ strobe is in cycle ``w + 6`` or later, and to
none whose /S/ strobe is earlier, whether the copy came through the bypass or
from the buffer, and however short it is.

Speed changes
~~~~~~~~~~~~~

A port's speed can be committed while it carries traffic, up or down, at
either side. No frame is cut short or sent at two speeds because of it, and
no copy is dropped for it. Take a ``COMMIT`` with write cycle ``w`` that
changes the speed of port ``p``.

The PCS models of ``p`` change pattern at a frame gap. The receive model
changes at cycle ``w + 3``, or after the /T/ of a frame then arriving. The
transmit model changes at cycle ``w + 7``: its strobes from cycle ``w + 7`` on
follow the new pattern, unless a frame is on the wire then (its /S/ taken
before ``w + 7`` and its /T/ not yet taken), and in that case at any cycle
of the gap after that frame, from the cycle after the strobe that takes its
/T/ to the cycle of the next /S/ strobe. A frame that starts in lane 8 of the
word holding the previous /T/ leaves no gap, so the change waits for the end
of that frame. The framer prepares every copy for the fastest speed
committed in the five cycles before it loads /S/, so such a frame is never
drained faster than it was prepared for. A copy leaves at the speed of
the pattern that sends it, which is the new one exactly when its /S/ strobe
comes after the change. Its transmit set still follows the rule above, so a
copy whose /S/ strobe is in cycle ``w + 6`` takes the new set, speed included,
on the old pattern.

A copy read from the buffer waits, before its /S/, until the egress FIFO holds
the prefill threshold for the speed it leaves at, or its end (see `Launch rule
and latency`_), which gives the threshold of a copy whose egress is raised
to 25G after its read began at 10G. Such a copy is never dropped for the
raise and never runs dry. The wait costs latency only, because no copy's
speed changes once its /S/ has left.

A copy granted on the fast path in decision cycle ``D``, of a frame received at
10G, does not leave at its launch cycle when its egress is committed to 25G in
any cycle from ``D`` to ``L - 1``. It is held like a copy read from the
buffer, and its /S/ waits until the egress FIFO holds 448 words of it or its
end, so the 10G bypass can feed it at 25G. ``CNT_SPEED_HOLD`` of its ingress
counts each copy so held. The hold is taken in cycle ``L - 1``, so a copy
whose egress stops before that cycle is discarded without a hold and counts
only in ``CNT_DROP_STOPPED``. For a stop that takes effect in ``L - 1`` or
``L`` the order is free, and the copy may or may not count as held. Every other fast-path copy leaves at its launch
cycle, at the first strobe at or after ``L`` of the pattern in force, also one
whose egress is committed down to 10G, which then leaves whole at 10G. The
latency bound of `Launch rule and latency`_ does not hold for a held copy, nor
for a copy of a 25G frame whose egress is on the 10G pattern at its launch,
whose /S/ can leave as late as cycle 19.

When the receive side of ``p`` takes 25G at a frame's SOF and the previous
frame that ``p`` received since the block reset came in at 10G, that frame and
every frame of ``p`` whose /S/ falls within the next 4,095 cycles take no fast
path, at either speed. Their copies are read from the buffer, and cut through where `Settings`_
allows it. This keeps the faster bypass from starving copies whose read began
while the port ran at 10G. The window counts cycles whether the port runs or
not, and a stop or soft reset neither restarts nor ends it. Frames that a
stopped port ignores are not received, so they are never the previous frame.

For example, a 10G frame with ``D = 7`` is granted on the fast path to idle
10G egress 5. A ``COMMIT`` with write cycle 6 raises port 5 to 25G, in the
committed set from cycle 8, which lies between ``D`` and ``L - 1 = 11``. The copy
does not leave in the first strobe at or after cycle 12. A 64-byte frame is
whole in the egress FIFO a few cycles after its end at the receive pins, and
leaves then, at 25G, and ``CNT_SPEED_HOLD`` of its ingress counts one. With write
cycle 10 or later the copy leaves at its launch cycle at 10G, and the transmit
model changes pattern after its /T/.

Global settings (``FORWARD_CTRL``, ``CPU_PAGE_LIMIT``, ``CUT_WORDS``,
``AGING_PERIOD``, ``DEVICE_ID``) are not shadowed and apply to frames whose
decision, admission or departure comes after the write. A trailer takes
``DEVICE_ID`` with the transmit settings: a copy whose /S/ strobe falls in
cycle ``t`` carries the value of cycle ``t - 4``, so a write with write cycle
``w`` reaches every copy whose /S/ strobe is in cycle ``w + 6`` or later and
none before.

Cut-through from the buffer is allowed when the ingress is in cut-through mode,
the egress is not faster than the ingress, and the egress is not the CPU. The
egress speed is the one committed when the copy's read begins.
Otherwise the copy waits until the frame is received whole and good. An
ingress in store-and-forward mode takes no fast path either, so every copy of
its frames leaves from the buffer once the frame is whole.

Tables
------

Format and capacity
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - table
     - key
     - value
     - entries that always fit
   * - unicast
     - VID, MAC
     - port, static, hit
     - 8,192
   * - multicast
     - VID, IPv4 group
     - port map of N + 1 bits
     - 4,096
   * - VLAN
     - VID
     - member map, untag map
     - 4,096

The unicast and multicast tables are two-way cuckoo hashes with four entries
per bucket and an eight-entry stash. Entry indices run over way, bucket and
slot, then the stash: index = way x B x 4 + bucket x 4 + slot, and the stash
starts at 2 x B x 4, with B of 1,280 for unicast and 640 for multicast.

Commands
~~~~~~~~

Software writes the argument registers, then ``TBL_CMD``. ``TBL_STATUS`` is
busy until every copy of the table has the change, and then done with a
status. The result of a command is written back into the argument registers,
so the entry found is read from the same addresses that were written. A
command's arguments are taken when ``TBL_CMD`` is written, and a later change
of the argument registers does not affect it.

A read of ``TBL_STATUS`` issued after the write response of ``TBL_CMD``
shows the new command: busy, or done with its own status, never the done and
status of the command before. An argument register that software
writes while a command is busy takes the write at once, and the registers that
the command writes back then take the command's result when it completes, so
they always read as the result once ``TBL_STATUS`` shows done. A write in the
completion cycle itself is taken by every register but those the command
writes back. The commands write back these registers and no others:

.. list-table::
   :header-rows: 1

   * - command and status
     - registers written back
   * - insert, ``TBL_OK`` or ``TBL_EXISTS``
     - ``TBL_INDEX``
   * - lookup, ``TBL_OK``
     - ``TBL_INDEX`` and the entry
   * - read by index, ``TBL_OK``
     - the entry
   * - VLAN read, ``TBL_OK``
     - the member and untag maps
   * - every other command and status
     - none

A unicast entry is written back into ``TBL_VID``, ``TBL_KEY_LO``,
``TBL_KEY_HI`` and ``TBL_PORT``, and a multicast entry into ``TBL_VID``,
``TBL_KEY_LO`` (the group) and the member map. The entry's valid, hit and
static flags are read in ``TBL_STATUS`` only.

.. list-table::
   :header-rows: 1
   :widths: 8 20 36 36

   * - op
     - name
     - arguments
     - result
   * - 1
     - ``TBL_OP_INSERT``
     - unicast: VID, key, port, static. Multicast: VID, group, map.
     - ``TBL_OK`` and ``TBL_INDEX``. ``TBL_EXISTS`` and ``TBL_INDEX`` when the
       key was already present, in which case the entry takes the values
       given. ``TBL_FULL`` when no place was found, with the table and the
       argument registers unchanged and no entry moved.
   * - 2
     - ``TBL_OP_DELETE``
     - VID and key or group
     - ``TBL_OK`` or ``TBL_NOT_FOUND``
   * - 3
     - ``TBL_OP_LOOKUP``
     - VID and key or group
     - ``TBL_OK`` with the entry and ``TBL_INDEX``, or ``TBL_NOT_FOUND``
   * - 4
     - ``TBL_OP_READ_INDEX``
     - ``TBL_INDEX``
     - ``TBL_OK`` with the entry, ``TBL_EMPTY`` for a free place,
       ``TBL_BAD_ARG`` for an index past the table
   * - 5
     - ``TBL_OP_VLAN_WRITE``
     - VID, member map, untag map
     - ``TBL_OK``
   * - 6
     - ``TBL_OP_VLAN_READ``
     - VID
     - ``TBL_OK`` with the member and untag maps, also of a VLAN without
       members. Entry valid is set when the VLAN has a member.
   * - 7
     - ``TBL_OP_FLUSH_DYNAMIC``
     - unicast table
     - ``TBL_OK`` once every dynamic unicast entry is deleted. On the
       multicast table it does nothing and ends with ``TBL_OK``.

A command ends with ``TBL_BAD_ARG`` and changes nothing when its operation does
not fit the table (a VLAN operation on the unicast table, for instance), when a
unicast insert names a group MAC address or a port above N, or when a multicast
command names an address outside 224.0.0.0/4. Operation 0 does nothing and ends
with ``TBL_OK``. Operations 8 to 15, and every operation but 0 on table code 3,
end with ``TBL_BAD_ARG``. Table commands send no event messages.

Each change of an entry is atomic. A frame looks its entry up once and keeps
the result, so every frame sees either the old or the new entry and never a
mix. The early and final decisions of a 10G frame are the exception: when a
command changes an entry between them, the early decision may use the old entry
and the final decision the new one, and the copies then follow the final
decision as `Forwarding`_ gives. An insert that moves other entries to make
room writes each moved entry in its new place before clearing its old one, so
every entry can be found at every cycle.

Reset and start-up
------------------

Block reset
~~~~~~~~~~~

``rst_n`` resets the whole block at once. It is asserted asynchronously and
released through the block's reset synchronizer, so the logic leaves reset two
cycles after ``rst_n`` rises. Every register and counter takes its reset
value. Table and buffer contents are not reset. They are rebuilt by the init
engine, which starts when reset ends and clears the tables, writes the default
VLAN and builds the free lists. It sets ``STATUS.init_done`` when it is
finished.

.. list-table::
   :header-rows: 1

   * - interface
     - in block reset
     - after reset, before init_done
   * - register bus
     - ready low, nothing taken
     - works from the first cycle
   * - table commands
     - none
     - ``TBL_STATUS`` and ``STATUS`` busy, writes of ``TBL_CMD`` ignored
   * - receive ports
     - ignored
     - frames ignored and not counted
   * - CPU inject stream
     - ``s_axis_tready`` low
     - ``s_axis_tready`` low
   * - transmit ports
     - /I/ in every lane
     - /I/ in every lane
   * - CPU receive stream
     - ``m_axis_tvalid`` low
     - ``m_axis_tvalid`` low
   * - ``pps_out``
     - low
     - low until enabled

An access whose address is presented in the first cycle after the synchronized
reset ends is taken in that cycle.

Port enable and soft reset
~~~~~~~~~~~~~~~~~~~~~~~~~~

``PORT_CTRL`` acts at once and is not shadowed. A port is stopped while it is
disabled or in soft reset. A write with write cycle ``w`` that stops the port
stops it from cycle ``s = w + 2``, and a write that lets it run again restarts it
in cycle ``r = w + 2`` of its own write, the first cycle in which it runs again.
So a frame whose /S/ is at the receive pins in cycle ``s`` is dropped and one
whose /S/ is there in cycle ``r`` is received. A stopped port behaves as follows
as an ingress.

* It drops every frame it receives. A frame in progress when the port stops
  is ended as bad, so its cut-through copies are stomped and its buffered
  copies dropped. Its stomped copies hold some or all of the bytes received,
  edited as any copy is (untagging, padding and trailer), and close with an
  inverted FCS. The frame counts once as ``CNT_DROP_CODE``. A frame already
  cut at its MTU counts as oversize. When the stop is in force before the frame's
  decision cycle, the frame counts in no other counter, also when its VLAN
  leaves the port out or the port restarts before the decision. At 10G the
  decision meant in this item is the final one, in cycle ``V3 + 3`` (``V3`` as
  in `Fast path`_). A stop in the decision cycle itself may go either way, and
  a frame decided before the stop keeps the drops of its decision. Its copies
  that were queued before the stop, because its forwarding decision came first,
  are dropped at the queue heads like those of the next item and each counts as
  ``CNT_DROP_DISABLED``.
* Every frame it received before the stop that is still in its buffer is
  dropped, copy by copy, as it reaches the head of each queue, also after the
  port restarts. Each such copy counts as ``CNT_DROP_DISABLED`` of the port. A
  frame whose /T/ was at the receive pins before cycle ``s`` counts as
  received before the stop, also when its decision comes later, so each of
  its copies is sent or counts once as ``CNT_DROP_DISABLED``.
* A copy whose read from the buffer was granted before the stop is not in a
  queue any more and is sent as granted, also when it waits as the next copy
  of a busy egress. It leaves whole when its frame had ended good, and
  stomped when the frame was still arriving at the stop.

As an egress, a stopped Ethernet port is granted no new transfer and sends /I/.
Every copy for it has exactly one of these outcomes.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - copy
     - outcome
     - counted as
   * - its /S/ and /T/ taken by strobes in cycle ``s`` or earlier
     - left whole
     - a frame sent
   * - its /S/ taken in cycle ``s`` or earlier, its /T/ not
     - cut short: the first strobe after ``s`` takes /E/ in lane 0 and /T/
       in lane 1
     - once in ``CNT_TX_FRAMES``, ``CNT_TX_STOMPED`` and ``CNT_TX_CUT`` or
       ``CNT_TX_STORED``, with nothing added to ``CNT_TX_BYTES``
   * - its /S/ not taken by cycle ``s``, transfer granted before the stop
     - discarded at the egress, also when it arrives after the restart
     - ``CNT_DROP_STOPPED`` of the port
   * - queued before the restart, transfer not granted
     - dropped at the head of its queue, also after the restart
     - ``CNT_DROP_DISABLED`` of its ingress
   * - queued after the restart
     - sent
     - a frame sent

A transfer granted before the stop covers a copy granted on the fast path, a
copy whose read from the buffer was granted, every copy chained onto that read
stream, the copy granted as the egress's next copy while the one ahead of it
still ends, and every copy already in the egress FIFO. The egress discards
such a transfer to its end, also after the restart, and the port is granted
nothing new until it has ended, which takes at most ``X`` cycles (see `Service
bound`_). So no source is left holding the port, and none of its copies
leaves after the restart. A copy is queued when its frame's forwarding
decision is taken, so a frame whose /S/ reaches its ingress pins from 24
cycles before to 4 cycles after the restart may have its copy for the port
sent or dropped.

Whether a copy that was not sent had its transfer granted before the stop is
not seen at the pins, apart from a copy granted on the fast path, which is
always discarded at the egress. A testbench therefore checks the sum: every
copy for the port that was queued before the restart and whose /S/ was not
taken by cycle ``s`` adds exactly one to ``CNT_DROP_STOPPED`` of the port or to
``CNT_DROP_DISABLED`` of its ingress. For example, a 10G egress with three
64-byte copies in its FIFO, one on the wire with its /T/ not yet taken, and a
stored copy held as its next copy, counts the frame on the wire as stomped and
adds 4 to ``CNT_DROP_STOPPED``. A copy still queued behind them adds 1 to
``CNT_DROP_DISABLED`` of its ingress.

A stopped port keeps its settings and counters. When it restarts, its egress
discards until the next frame begins, so no fragment with a good FCS can
leave. Frames it receives from then on are forwarded normally.
``PORT_STATUS.busy`` is counted, not timed. It reads 1 from the write that
stops the port for as long as the port is stopped, and after the restart for
as long as any buffer still holds a copy for the port that was queued before
the restart, or a queued copy of a frame that the port received before the
stop. It reads 0 at most four cycles after the restart or after the last of
those copies leaves its queue, whichever is later. A transfer that was already
granted when the port stopped does not hold busy.

For the CPU port, a stop also holds ``s_axis_tready`` low. A packet that was
being injected, whether its header waits for buffer room or its data flows, is
dropped and counted in ``INJECT_DROPS``, and once the port
runs again its remaining beats are taken and discarded up to ``tlast``. An
injected frame's copies are queued when the buffer takes its header with room
for it. A packet cut by a stop counts once in ``INJECT_DROPS``, and each copy
already queued also counts as ``CNT_DROP_DISABLED`` of the CPU port. No new
frame or event enters the stream to the CPU while it is stopped. A copy of
which any beat reaches the CPU egress while the port is stopped is dropped
whole and adds one to ``CNT_DROP_STOPPED`` of the CPU port. Copies queued for
the CPU are dropped at the queue heads as for an Ethernet egress, and frames
already complete in the CPU egress FIFO are still delivered on ``m_axis``. So
every copy to the CPU is delivered or counted once, in ``CNT_DROP_ADMISSION``,
``CNT_DROP_CPU_LIMIT`` or ``CNT_DROP_DISABLED`` of its ingress or in
``CNT_DROP_STOPPED`` of the CPU port.

No interface accepts a transfer while the logic behind it is in reset.

Requests that meet
------------------

Where two requests can reach one address or resource in the same cycle, the
outcome is as below. Where the table says the order is free, a testbench must
accept either order.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - requests
     - outcome
   * - table write and a frame's lookup of the same entry
     - order free. The frame gets either the old or the new entry whole and
       keeps it for all its copies. A frame whose /S/ reaches the pins more
       than 40 cycles before the command's write gets the old entry, and one
       whose /S/ comes more than 5 cycles after the poll that shows
       ``TBL_STATUS`` done gets the new one.
   * - multicast group rewritten while its frames are in flight
     - frames looked up before the change keep the old map. Frames whose
       lookup starts after ``TBL_STATUS`` shows done get the new one.
   * - CPU command and a learn, move or aging change of the same entry
     - the two are applied one after the other in either order. Each is atomic,
       and an entry deleted by the CPU may be learned again by the next frame.
   * - two learn requests on one bucket or for one address
     - applied in the order they entered the learn queue, each seeing the
       change of the one before.
   * - ``TBL_CMD`` written while busy
     - the write is ignored. Software must wait for done.
   * - read of ``TBL_STATUS`` right after ``TBL_CMD``
     - the read shows the new command (see `Commands`_).
   * - write of an argument register while a command is busy
     - the command keeps the arguments it took, and the registers it writes
       back hold its result once it is done (see `Commands`_).
   * - 1PPS edge between the reads of one capture
     - order free. Each capture register is read on its own, so reads that
       span an edge can mix two captures. Edges come a second apart, so reads
       made within a second of the edge that set capture valid see one
       capture.
   * - counter read and an increment in the same cycle
     - order free. No increment is lost or counted twice, and the value read
       holds every event up to some cycle between the read request and the
       response.
   * - two reads of low halves before a high half
     - the high half read returns the half latched by the latest low read.
   * - register read and write of one address in the same cycle
     - order free. The read returns the old or the new value.
   * - ``COMMIT`` during a frame
     - the frame keeps its settings. Each side takes the new set at its next
       frame boundary, so a frame may be received with the new receive
       settings and sent with the old transmit settings, or the reverse.
   * - shadow write in the cycle of ``COMMIT``
     - writes are taken one at a time, so a write is either before the commit
       and included, or after it and left in the shadow.
   * - two fast-path requests for one egress
     - neither is granted on the fast path. Both copies are queued and served
       in round-robin order from the buffers, so the latency bound does not
       apply to them.
   * - fast-path request and a queued copy from another ingress, both for one
       idle egress
     - the fast path takes the egress, unless the egress has held a normal
       grant for a full cycle already. The queued copy is then granted when
       the fast-path frame has been sent. An egress whose normal grant has
       stood for a cycle is left to the normal path, so fast-path frames cannot
       hold a queued copy back for good. The normal grant stands from the
       fourth cycle after the queued copy became eligible at its queue head,
       which the pins do not show, so near that cycle either copy may go
       first.
   * - fast-path request at an ingress whose read streams are all busy or held
       for a reserved copy
     - the fast path uses its own stream, so the copies are granted as at any
       other ingress.
   * - multicast frame to idle and busy egresses
     - copies to idle egresses of the ingress speed start together on the fast
       path. Copies to busy egresses, or to egresses of the other speed, are
       sent later from the buffer, in order.
   * - ``FORWARD_CTRL`` written between the early and the final decision of a
       10G frame
     - order free. The final decision may take the new value while the early
       one took the old. Copies that the early decision launched outside the
       final map are then stomped and counted as ``CNT_DECISION_STOMP``, and
       copies that the final map adds are sent from the buffer, as for any
       other difference between the two decisions.
   * - ``DEVICE_ID`` written while copies wait or leave
     - each copy takes the value that `Settings`_ gives, whatever its path.
   * - step and adjust in the same ``TB_CTRL`` write
     - the step is applied and the adjust is ignored.
   * - snapshot with step or adjust in the same write
     - the snapshot holds the time before the step or adjust.
   * - 1PPS edge in cycle ``c`` and a clear of capture valid with write cycle
       ``c + 2``
     - the capture wins and capture valid stays set. A clear with write cycle
       ``c + 3`` or later clears it.
   * - bad FCS found after copies have started
     - every copy on the wire is stomped and every buffered copy dropped.
   * - soft reset or disable during a frame
     - see `Port enable and soft reset`_.
   * - unicast frame after a flooded frame to the same DA
     - the unicast frame leaves behind the flooded copy on that egress, since
       both are unicast class.

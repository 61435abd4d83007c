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
/T/ in the same word hold /I/, and words between frames hold /I/ in every lane.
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
speed its models change pattern at a frame gap.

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
FCS that applies. A /S/ inside a frame ends that frame with a code error and
starts a new one. A bad frame is never sent from the buffer after its end.
Copies that are already on the wire when the verdict comes are stomped (see
`Transmit`_), and every other copy is dropped.

Transmit
~~~~~~~~

The PCS model of port p takes ``xgmii_tx_data[p]`` and ``xgmii_tx_ctrl[p]`` in
each cycle in which ``xgmii_tx_strobe[p]`` is high. In other cycles the outputs
carry no meaning. When it has nothing to send, the port sends /I/ in every
lane.

Frames leave with the framing above, /S/ in lane 0 or 8 and a new FCS computed
over the bytes sent. The gap between frames is kept at an average of 12 bytes
with a deficit idle count. The gap of a frame is the number of lanes from its
/T/ (included) to the next /S/ (excluded). The deficit ``d`` is 0 after reset
and after each gap becomes ``max(0, d + 12 - gap)``. It must never exceed 7.
When the next frame is ready, the framer sends the shortest gap that puts /S/
in lane 0 or 8 and keeps ``d`` at or below 7, so gaps lie between 5 and 19
bytes. A gap is longer when the next frame is not ready.

A frame that ends in error is stomped. It is sent whole, with every bit of its
FCS inverted, /E/ in the lane that follows the last FCS byte and /T/ in the
lane after that. A receiver sees a code error and an FCS error. A frame that
must end before all its bytes are sent (when its egress stops, for instance)
ends with /E/ in lane 0 and /T/ in lane 1 of the next word. Bad received frames,
copies stomped by a late forwarding decision and copies whose ingress port
entered soft reset during the frame all leave this way.

Launch rule and latency
~~~~~~~~~~~~~~~~~~~~~~~

Cycle 0 of a frame is the cycle in which its /S/ is valid at the receive pins.
A copy granted on the fast path, which goes through the bypass, leaves with /S/
in the first strobe cycle of the egress at or after cycle ``L``, where ``L`` is
12 for a 10G ingress and 14 for a 25G ingress. A copy read from the buffer,
whether cut through while the frame is still arriving or stored whole, leaves
once at least 224 words (header included) or its end are in the egress FIFO,
so its departure cycle is not fixed.

.. list-table::
   :header-rows: 1

   * - quantity
     - value
   * - ``L`` at 10G ingress
     - 12 cycles
   * - ``L`` at 25G ingress
     - 14 cycles
   * - latency, /S/ in to /S/ taken by the egress PCS model
     - at most 16 cycles (49.6 ns)

The latency bound holds for every 10G to 10G and 25G to 25G pair whose egress
is idle when the forwarding decision appears and has no other frame granted in
that cycle, for frames of 64 to 9,216 bytes, with the trailer and PTP
correction on. An egress is idle when it has nothing queued, connected or in
its FIFO. The ingress also needs a free crossbar stream that is not held for
one of its queued copies (see `Service bound`_). All copies of a multicast frame to idle egresses of one speed leave
in the same cycle, which follows from the strobe alignment above.

A 10G ingress feeding a 25G egress is always stored first. A 25G ingress can
cut through to a 10G egress.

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
reading never holds up the other queues.
The fields used are parsed from the first 48 bytes of the frame. A field that
lies further in (an IPv4 header with options pushing the UDP header past byte
47, for instance) is not seen, and the frame is treated as if that field were
absent. An IPv4 header must have version 4 and a header length of at least
five words. A PTPv2 event message is one whose messageType (the low four bits
of its first byte) is 0 to 3, sent either with EtherType 0x88F7 or in UDP to
destination port 319.

A source address is learned only from a frame that passes step 2. The CPU
receives at most one copy of a frame, and its header carries the reason
(``tg_cpu_reason_e``) of the step that put the CPU into the map.

At 10G the decision can be taken twice. An early decision from the first 16
frame bytes drives the copies that cut through, and the final decision from the
first 48 bytes follows. Copies launched outside the final map are stomped and
counted as ``CNT_DECISION_STOMP`` at the ingress, and copies that the final map
adds are sent from the buffer. Every frame takes the early decision at 10G,
frames to 01:00:5E:00:00:xx included (224.0.0.0/24, but also groups such as
239.0.0.x and 224.0.0.107 that share those MAC addresses). When the third word
shows an IGMP frame to be trapped, the copies already launched are stomped, so
at 10G an IGMP report sent to an installed group is stomped on that group's
ports and reaches the CPU. At 25G the final decision is the only one.

A 10G frame to an IPv4 group forwards early on the union of the port maps of
all multicast entries of its VID that share the group's low 23 bits (normally
one entry). At most eight groups of one VID may share their low 23 bits in the
table buckets, besides the stash.

VLAN handling
~~~~~~~~~~~~~

Each VLAN entry holds a member map and an untag map. A tagged frame leaves an
egress whose untag bit is set with its tag removed. The switch never adds a
tag, so an untagged frame leaves untagged everywhere. A frame shortened by
untagging below 60 bytes, counting the trailer when there is one, gets zero
bytes added before the trailer until it reaches 60, so it never leaves
shorter than 64 bytes.

After the block reset VLAN 1 has every port and the CPU as members and every
port untagged. Every other VLAN has no members.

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
     - stomped when outside the final map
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
     - discarded at the egress
     - dropped at the queue head while the egress is stopped
     - ``CNT_DROP_DISABLED``, ingress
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
its own 64 pages of 256 bytes.

Service bound
~~~~~~~~~~~~~

A copy that waits in a buffer for its egress is granted within a bounded
number of rounds, whatever the other traffic of its ingress and egress. Each
ingress drives at most four crossbar streams and reads its buffer at no more
than 37.5 Gb/s. Each ingress also watches one of its requesting copies at a
time, taken in turn over its unicast and multicast copies to each Ethernet
egress, until that copy is granted or its request is withdrawn. A round of an
ingress is a cycle in which it starts to watch a copy. A watched copy that has
waited ``A`` cycles (128, or 8 in the 4-port build) gets the next free stream
of its ingress and the budget for its speed reserved for it. While the
reservation holds and the copy fits the budget, the ingress's other copies and
its fast path may not take the last free stream.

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
cycles. For 1,518-byte frames with a 10G egress ``X`` is about 400 cycles,
which gives 6,036,096 cycles in the 32-port build and 22,864 in the 4-port
build. This is the worst case of the argument in the design document, far
above a usual wait. A copy to the CPU egress also waits for room in the CPU
egress FIFO, which only the CPU frees, so no bound holds for it.

The arbiter's ports carry what a checker needs: the request
(``ibm_arb_req[i].uc_req[e]`` or ``mc_req[e]``), the grant
(``arb_ibm_grant[i]`` with ``valid`` set, ``fast`` clear, bit ``e`` of
``port_map`` set and ``mc`` giving the class) and, inside ``tg_arbiter``, the
round (``watch_start[i]``), the watched copy (``watch_valid_q[i]``,
``reserve_map_q[i]``, ``reserve_mc_q[i]``) and its reservation
(``reserve_valid_q[i]``, and ``reserve_ready[i]`` once it holds a stream and
the budget).

Learning and aging
~~~~~~~~~~~~~~~~~~

On a port with learning on, the source address of every good frame is looked up
in the unicast table. Group and all-zero source addresses are never learned. A missing address is learned as a dynamic entry on the
ingress port, an address found on another port is moved there, and a found
entry is marked as hit. Requests from a frame are held until the frame ends and
are discarded if it is bad. A static entry is never moved or aged. Learned,
moved, aged and table-full events are sent to the CPU as event messages.

The aging sweep visits every unicast entry once per ``AGING_PERIOD`` x 65,536
cycles. It clears the hit bit of an entry that has it set and deletes a dynamic
entry whose hit bit is already clear. An idle dynamic entry therefore leaves
the table between one and two periods after its last frame. A period of 0
stops aging.

Timestamps
----------

Time base
~~~~~~~~~

The time of day has 48-bit seconds, 32-bit nanoseconds and a 32-bit fraction of
a nanosecond. Each cycle it advances by ``TB_INCR_NS`` plus
``TB_INCR_FRAC`` x 2\ :sup:`-32` ns, and the nanoseconds wrap into the
seconds at 10\ :sup:`9`. A free-running time in units of 2\ :sup:`-16` ns (48
bits, wrapping) advances by the same increment and is never stepped or
adjusted. Both are zero at the block reset and advance every cycle after it.
Every port sees the same time in the same cycle, the time of that cycle, so a
testbench can take the origin from one snapshot.

The CPU can step the time of day, add a signed offset to it and take a
snapshot of it (``TB_CTRL``). A step sets seconds and nanoseconds and clears
the fraction. A step to 10\ :sup:`9` ns or more is ignored. An adjust adds
``TB_ADJUST_NS`` as a signed count of nanoseconds, carrying into or borrowing
from the seconds, and an offset of a second or more either way is ignored.
Step, adjust and a change of the increment take effect a few cycles after the
register write, all in the same update, and never change the free-running
time, so residence times are unaffected.

A rising edge of ``pps_in`` is captured with the time of day of the cycle in
which the synchronizer first registered it, in ``TB_PPS_SEC_*``, ``TB_PPS_NS``
and ``TB_PPS_FRAC``, and sets the capture-valid bit. A level that is already
high when reset ends is not an edge. When enabled, ``pps_out`` is asserted from
the first cycle of each second of the time of day for ``TB_PPS_CTRL[31:16]``
cycles (one cycle for 0).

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
plus eight byte times at the egress speed when /S/ is in lane 8, plus the
egress ``PORT_TX_COMP``.

Trailer
~~~~~~~

An egress port can add a 12-byte timestamp trailer (``PORT_CFG`` trailer). In
append mode the frame keeps its original FCS as payload, the trailer follows,
and a new FCS closes the frame, which grows by 16 bytes. In replace mode the
original FCS is removed and the trailer and a new FCS take its place, so the
frame grows by 12 bytes. Frames to the CPU never carry a trailer. Fields are in
network byte order:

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

With PTP correction on at the egress, the egress acts as a one-step
transparent clock for PTPv2 event messages over Ethernet (EtherType 0x88F7)
and over UDP/IPv4 (destination port 319), untagged or with one VLAN tag. A
message is an event message when its versionPTP is 2 and its messageType is 0
to 3. The egress finds these fields itself, and corrects a message only when
its correctionField ends within the first 64 bytes of the frame as received,
which holds for IPv4 headers of up to six words untagged and five tagged.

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
FCS. ``s_axis_tkeep`` is not used, because the header's length gives the bytes
of the last beat.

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
its header beat is taken. After a header beat ``s_axis_tready`` is held low
until the CPU port's buffer has room for the whole frame, so the CPU is held
back and nothing is dropped for lack of room. ``s_axis_tready`` is also low for
a few cycles after each packet.

The header length decides the frame. A packet that ends before that length is
dropped, and beats past it are taken and discarded up to ``tlast``. A header
beat with ``tlast`` set, or with a length outside 60 to 9,212 bytes, is
dropped with the rest of its packet. Each dropped packet counts once in
``INJECT_DROPS``.

Receive stream
~~~~~~~~~~~~~~

Frames and event messages for the CPU leave on ``m_axis``. A frame is a header
beat followed by the frame bytes without FCS, ``tlast`` on the last beat. Only
whole good frames reach the CPU.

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
     - unicast DA not found, sent by ``uc_miss_cpu``
   * - 2
     - ``CPU_REASON_MC_MISS``
     - multicast miss, sent by ``mc_miss_cpu``
   * - 3
     - ``CPU_REASON_BCAST``
     - broadcast, sent by ``bcast_cpu``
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

An event message is a single beat with ``tlast`` set and bit 127 set:

.. list-table:: Event message
   :header-rows: 1

   * - bits
     - field
   * - ``[2:0]``
     - kind: 1 learned, 2 moved, 3 aged, 4 table full
   * - ``[14:3]``
     - VID
   * - ``[62:15]``
     - MAC address
   * - ``[68:63]``
     - port
   * - ``[74:69]``
     - old port (moved)
   * - ``[127]``
     - 1

Events travel between frames and never inside one. When their queue is full an
event is dropped and counted in ``EVENT_DROPS``. A CPU that stops reading
holds only its own copies. Other traffic keeps its latency and rate, and CPU
copies beyond the page limit are dropped and counted.

Register bus
------------

The AXI4-Lite slave takes one write and one read at a time. A write's address
and data may arrive in either order. Every mapped word address answers OKAY
and every other address, unaligned ones included, answers SLVERR, with read
data 0 and no effect for a write. Byte strobes are honoured, so a write changes
only the bytes whose ``wstrb`` bit is set. Fields that are read-only, and the
bits of a register that no field uses, ignore writes and read as 0. Write-only
registers read as 0. Plain registers answer a read in the cycle after the
address is taken, and counters a few cycles later.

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
     - ``[6:0]`` pages that the CPU queue of each ingress may hold before CPU
       copies are dropped (32)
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
       trailer: 0 off, 1 append, 2 replace (0), ``[4]`` PTP correction (0),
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
     - ``[0]`` busy: the port runs again, but frames it received before it was
       last stopped may still be waiting in its buffer to be dropped

A 1518-byte MTU admits an untagged frame of standard size. A tagged frame of
1522 bytes needs an MTU of 1522.

Counters
~~~~~~~~

Every port, the CPU included, has 23 counters of 64 bits at 0x4000 + p x
0x100 + c x 8, where c is the counter number (``tg_counter_e``). The low half
is at offset 0 and the high half at offset 4. Reading a low half latches the
high half of the same counter, and the next read of any high half returns the
latched value, so a 64-bit value is read as low half, then high half. Counters
start at zero after the block reset, are never cleared otherwise, and wrap at
2\ :sup:`64`.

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
     - bytes of the frames received, FCS included
   * - 2
     - ``CNT_TX_FRAMES``
     - frames sent, stomped ones included
   * - 3
     - ``CNT_TX_BYTES``
     - bytes of the frames sent, FCS and trailer included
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
     - frames sent cut-through
   * - 20
     - ``CNT_TX_STORED``
     - frames sent after being stored whole
   * - 21
     - ``CNT_TX_STOMPED``
     - frames sent stomped
   * - 22
     - ``CNT_DECISION_STOMP``
     - copies stomped because the final decision left them out

The CPU port's receive counters (0, 1 and 4 to 14) stay at zero. Its transmit
counters count the frames delivered on ``m_axis``, with four bytes of FCS in
each length as on the other ports, and every such frame counts as stored.
Counters 15 to 18 and 22 are kept at the ingress port of the frame, the CPU
port included.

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

Global settings (``FORWARD_CTRL``, ``CPU_PAGE_LIMIT``, ``CUT_WORDS``,
``AGING_PERIOD``, ``DEVICE_ID``) are not shadowed and apply to frames whose
decision, admission or departure comes after the write.

Cut-through from the buffer is allowed when the ingress is in cut-through mode,
the egress is not faster than the ingress, and the egress is not the CPU.
Otherwise the copy waits until the frame is received whole and good.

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
       given. ``TBL_FULL`` when no place was found.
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
     - ``TBL_OK`` with the member and untag maps
   * - 7
     - ``TBL_OP_FLUSH_DYNAMIC``
     - unicast table
     - ``TBL_OK`` once every dynamic unicast entry is deleted. On the
       multicast table it does nothing and ends with ``TBL_OK``.

A command ends with ``TBL_BAD_ARG`` and changes nothing when its operation does
not fit the table (a VLAN operation on the unicast table, for instance), when a
unicast insert names a group MAC address or a port above N, or when a
multicast command names an address outside 224.0.0.0/4. Operation 0 does
nothing and ends with ``TBL_OK``. Table commands send no event messages.

Each change of an entry is atomic. A frame looks its entry up once and keeps
the result, so every frame sees either the old or the new entry and never a
mix. An insert that moves other entries to make room writes each moved entry
in its new place before clearing its old one, so every entry can be found at
every cycle.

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
disabled or in soft reset. A stopped port behaves as follows.

* It drops every frame it receives. A frame in progress when the port stops
  is ended as bad, so its cut-through copies are stomped and its buffered
  copies dropped.
* Every frame it received before the stop that is still in its buffer is
  dropped, copy by copy, as it reaches the head of each queue, also after the
  port restarts. Each such copy counts as ``CNT_DROP_DISABLED`` of the port.
* It is granted no new transfer, as ingress or as egress. A transfer to it
  that is in progress runs to its end and is discarded at the egress, so the
  sources lose no credit and stall on nothing.
* It sends /I/ on its transmit port. A frame it was sending is cut short and
  ended with /E/ and /T/.
* Copies from other ports that reach a queue head for it while it is stopped
  are dropped and count as ``CNT_DROP_DISABLED`` of their ingress. Copies that
  reach the head after it restarts are sent.
* It keeps its settings and counters.

When the port restarts, its egress discards until the next frame begins, so
no fragment with a good FCS can leave. Frames it receives from then on are
forwarded normally. ``PORT_STATUS.busy`` reads 1 while frames it received
before the stop may still be waiting to be dropped. The design bounds that
time by the worst case, so busy clears between 262,145 and 266,240 cycles
(about 0.81 ms) after the stop began.

For the CPU port, a stop also holds ``s_axis_tready`` low. A packet that was
being injected is dropped and counted in ``INJECT_DROPS``, and once the port
runs again its remaining beats are taken and discarded up to ``tlast``. No new frame or event enters the
stream to the CPU while it is stopped, and a frame that was arriving for it is
dropped, but frames already complete in the CPU egress FIFO are still
delivered on ``m_axis``.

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
       keeps it for all its copies.
   * - multicast group rewritten while its frames are in flight
     - frames looked up before the change keep the old map. Frames whose
       lookup starts after ``TBL_STATUS`` shows done get the new one.
   * - CPU command and a learn, move or aging change of the same entry
     - the two are applied one after the other in either order. Each is atomic,
       and an entry deleted by the CPU may be learned again by the next frame.
   * - ``TBL_CMD`` written while busy
     - the write is ignored. Software must wait for done.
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
       hold a queued copy back for good.
   * - fast-path request at an ingress whose one free stream is held for a
       reserved copy
     - no copy is granted on the fast path. The copies are queued.
   * - multicast frame to idle and busy egresses
     - copies to idle egresses of the ingress speed start together on the fast
       path. Copies to busy egresses, or to egresses of the other speed, are
       sent later from the buffer, in order.
   * - step and adjust in the same ``TB_CTRL`` write
     - the step is applied and the adjust is ignored.
   * - snapshot with step or adjust in the same write
     - the snapshot holds the time before the step or adjust.
   * - 1PPS capture and a clear of capture valid in the same cycle
     - the capture wins and capture valid stays set.
   * - bad FCS found after copies have started
     - every copy on the wire is stomped and every buffered copy dropped.
   * - soft reset or disable during a frame
     - see `Port enable and soft reset`_.
   * - unicast frame after a flooded frame to the same DA
     - the unicast frame leaves behind the flooded copy on that egress, since
       both are unicast class.

Hinge-TTE interface specification
=================================

Hinge-TTE is a store-and-forward Ethernet switch block with eight 10 Gb/s XGMII
ports and a host port. This document specifies what is seen at its ports and
registers. It is the reference from which the testbench and its reference
model are written, so every number that verification needs is given here.

Frames enter on an XGMII receiver or on the host AXI4-Stream input. Each frame
is classified on its destination address and VLAN ID, written into a shared
cell buffer while it arrives, checked at its end by the admission pipeline and
then queued to every destination port, or dropped and counted. Each egress
port sends its queued frames in class order. Configuration, tables, counters
and error logs are reached through the AXI4-Lite port.

Top-level ports
---------------

All ports are on the core clock except the XGMII ports, which are on their own
clocks. ``MAC_PORTS`` is 8 in the production configuration.

.. list-table::
   :header-rows: 1
   :widths: 26 10 10 54

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_core_i``
     - in
     - 1
     - Core clock, 575 MHz.
   * - ``rst_core_ni``
     - in
     - 1
     - Core reset, active low, asynchronous assertion.
   * - ``clk_tx_i``
     - in
     - 1
     - XGMII transmit clock shared by all ports, 156.25 MHz.
   * - ``rst_tx_ni``
     - in
     - 1
     - Transmit-domain reset, active low.
   * - ``clk_rx_i``
     - in
     - 8
     - XGMII receive clock of each port, 156.25 MHz, independent.
   * - ``rst_rx_ni``
     - in
     - 8
     - Receive-domain reset of each port, active low.
   * - ``xgmii_rxd_i``, ``xgmii_rxc_i``
     - in
     - 8 x 64, 8 x 8
     - XGMII receive data and control, single data rate on ``clk_rx_i``.
   * - ``xgmii_txd_o``, ``xgmii_txc_o``
     - out
     - 8 x 64, 8 x 8
     - XGMII transmit data and control on ``clk_tx_i``.
   * - ``host_in_t*``
     - in
     - 64 data
     - AXI4-Stream host input: ``tvalid``, ``tready`` (out), ``tdata``,
       ``tkeep`` (8), ``tlast``, ``tuser`` (16).
   * - ``host_out_t*``
     - out
     - 64 data
     - AXI4-Stream host output: ``tvalid``, ``tready`` (in), ``tdata``,
       ``tkeep`` (8), ``tlast``, ``tuser`` (17).
   * - ``s_axil_*``
     - in/out
     - 32 data
     - AXI4-Lite slave, 16-bit byte address, all five channels. ``awprot``
       and ``arprot`` are ignored.
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, high while any enabled status bit is set.

The top-level parameters ``MAC_PORTS``, ``CELLS``, ``STREAMS``, ``BUCKETS`` and
``DISPATCH_ENTRIES`` default to 8, 8,192, 4,096, 512 and 1,024. Reduced values
are used only for proofs, the small configurations of the unit testbenches,
the gate-level netlist (the sizes of ``GL_SIZES``) and reduced layouts.

Byte and lane order
-------------------

XGMII lane n is bits 8n+7:8n of the data bus and bit n of the control bus.
The first byte of a frame on the wire is lane 0 of the word that follows the
start character when the start is on lane 0, and lane 4 of the word after the
start word when the start is on lane 4. On the AXI4-Stream ports byte n of
``tdata`` is bits 8n+7:8n and the first byte of a frame is byte 0 of its first
beat. ``tkeep`` is contiguous from byte 0, and only the last beat of a frame
may have bytes missing. The host input drops a frame that breaks this rule
(see Host ports).

Frames on the host ports carry no FCS. Frames on the XGMII carry a preamble,
SFD and FCS. Inside the switch a frame is stored without its FCS. Every length
in this document that is not called a wire length is a stored length: a
minimum-size 64-byte Ethernet frame has a stored length of 60.

Clocks, resets and initialization
---------------------------------

Each domain has its own reset. A reset is asserted asynchronously and released
synchronously to its clock. The effects of each reset alone are:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Reset
     - Effect
   * - core
     - Every frame inside the switch is lost without being counted, except
       as follows. A frame whose terminate character is due at the XGMII by
       the third rising transmit clock edge after the assertion ends
       normally, although it is not counted as ``SENT``, and no frame starts
       after the third edge. A frame still being sent after the third edge
       either ends normally in the same way or has an error character in
       place of its remaining bytes, followed by idle. From the seventh edge
       on, every lane carries idle until the core is ready. A frame that a
       receiver is taking in when the core reset is asserted is lost, and may
       be counted once as ``RX_DROPPED``. Frames that arrive later are
       dropped until the core is ready. The host input and the AXI4-Lite port
       hold their ready outputs low. After release the core clears its RAMs
       by hardware sweeps, which take at most 8,400 core cycles, and then
       becomes ready. Counters, tables and configuration are back at their
       reset values.
   * - tx
     - From the assertion of ``rst_tx_ni`` to the word launched at the third
       rising transmit clock edge after its release, every lane of every port
       carries idle (``xgmii_txc_o`` all ones). A frame being transmitted is
       cut where the reset is asserted, and a receiver takes the idle inside
       it as a coding error. A frame whose terminate character is on the pins
       when the reset is asserted is counted as ``SENT``, although the reset
       cuts that word. Frames that the egress ports dispatch while the
       transmitters are in reset are discarded and counted as
       ``RESET_DROP``. Forwarding resumes with the next frame after release.
   * - rx n
     - A frame that port n was receiving is dropped and counted as
       ``TRUNCATED``. Frames arriving on port n during the reset are lost.
       Other ports are not affected.

In a two-state simulator that starts every flop at random, a reset
synchronizer can start with its output low. The logic behind it then takes
its reset values at the first clock edge of its domain after the assertion,
and not at the assertion itself.

No port accepts a transfer while the logic behind it is in reset or
initializing. The first transfer in the first cycle after a reset ends is
handled normally, once the core is ready. The status register's ready bit
(see the register map) reports the end of initialization.

The XGMII receivers are the exception. Each receive domain takes the ready
state of the core through a two-stage synchronizer, and after a receive reset
the receiver also waits until its receive FIFO has linked up with the core
side. After initialization, the receive edges are counted from the core clock
edge at which ``STATUS.READY`` is set, which is the edge after which the
AXI4-Lite ready outputs are first high. Edge 1 is the first rising edge of the
port's receive clock after that core edge. After a receive reset, edge 1 is
the first rising receive clock edge at which ``rst_rx_ni`` is high. What
happens to a frame depends on the edge at which the word that holds its start
character is sampled:

.. list-table:: Frames at the end of a reset
   :header-rows: 1
   :widths: 22 14 22 20 22

   * - End of
     - Start character
     - Counted as ``RX_DROPPED``
     - Dropped or handled normally
     - Handled normally
   * - Initialization
     - Lane 0
     - Edge 1 or earlier
     - Edge 2
     - Edge 3 or later
   * - Initialization
     - Lane 4
     - Before edge 1
     - Edge 1
     - Edge 2 or later
   * - Receive reset
     - Lane 0
     - Edges 3 to 6
     - Edge 7
     - Edge 8 or later
   * - Receive reset
     - Lane 4
     - Edges 3 to 5
     - Edge 6
     - Edge 7 or later

A frame whose start character is sampled at edge 1 or 2 after a receive reset
is lost without being counted, as are frames that arrive during the core reset
itself. The rule counts edges, so it holds at every
receive clock frequency within its tolerance. The receive reset rows assume
the core clock at 575 MHz, because the link handshake crosses into the core
domain and back. In a zero-delay simulation the synchronizers take a new
value at the first edge after it changes, and the frames of the middle column
are handled normally.

XGMII receive
-------------

A frame starts with the start character (0xFB, control) on lane 0 or lane 4,
followed by six 0x55 bytes and the SFD (0xD5). A frame whose preamble or SFD
differs is not received, and it is counted as ``RX_DROPPED``. The frame ends at
the terminate character (0xFD). The last four bytes before it are the FCS.
Every frame whose start character follows the previous terminate by at least
5 bytes, the smallest gap that IEEE 802.3 lets a receiver see, is received. A
start that follows a terminate more closely can be lost without being
counted.

.. list-table:: Receive errors
   :header-rows: 1
   :widths: 20 80

   * - Status
     - Condition
   * - ``FCS``
     - The FCS does not match the frame.
   * - ``RUNT``
     - The stored length is under 60 bytes.
   * - ``OVERSIZE``
     - The wire frame is longer than 9,216 bytes. Only its first 9,212 bytes
       are stored.
   * - ``CODE``
     - A control character other than the terminate, or an error character,
       appears inside the frame.
   * - ``TRUNCATED``
     - The frame was cut by a reset or by a full receive FIFO.

When several conditions hold, the one listed lowest in the table above is
reported, except that ``FCS`` is reported only when no other condition holds.
An idle (0x07) or start (0xFB) character inside a frame ends the frame where
it appears, with ``CODE``, and the bytes after it up to the next start are
ignored. A start character that ends a frame in this way does not start
another frame. Any other control character inside a frame, the error character
included, counts as one received byte and marks the frame ``CODE``, and the
frame runs on to its terminate. The receiver takes the last four bytes before
the end of every frame as its FCS, so the stored and counted length of a frame
that was cut or ended early is the number of bytes received less four. A frame
that ends four bytes or fewer after its SFD has a length of zero. It is counted
as one frame of zero bytes under its status (``CODE`` when an idle or start
character ends it) and is never forwarded.
A frame with any receive error is dropped by admission and counted under the
reason that matches its status.

Every received frame is stamped with the time of the receive clock edge at
which the receiver samples the word that carries its start character, plus
3.2 ns when the start was on lane 4. The
stamp is converted to synchronized time from the time base's latest
observation of the port's receive clock. After a step or a set the time base
observes the clock afresh within a few core cycles, and a frame converted
before that is converted with the previous observation carried through
continuous time, in the timeline of the core cycle that converts it. Its
arrival time can then be 1 ns further off, because synchronized and continuous
time can differ in their fraction of a ns. In either case the converted
arrival time is within 5.2 ns of the true time of the start character, with
receive clocks up to 200 ppm away from the core clock. The last arrival time
of each port can be read through the register map.

XGMII transmit
--------------

The transmitter sends the start character on lane 0 or lane 4, the preamble,
the SFD, the frame, the FCS that it generates, and the terminate character. The
time of a transmitted character is the rising transmit clock edge that launches
its word onto the pins, plus 0.8 ns per lane above lane 0 (3.2 ns for a start
on lane 4). Between frames it keeps a deficit idle count. A gap is counted from
the terminate character, or from the character after an error character, to the
next start character. Every gap is at least 9 bytes, and over any run of
consecutive gaps they fall short of 12 bytes by at most 3 bytes in all. When
the next frame has reached the transmitter before the previous one ends and is
not held for a launch time, the gap is at most 15 bytes, and over any run of
such gaps they exceed 12 bytes by at most 3 bytes in all, so their average is
12 bytes. A frame that ends with an error (an uncorrectable buffer error, or a
core reset) has an error character (0xFE, control) in place of its remaining
bytes, FCS and terminate, followed by idle. A transmit reset cuts a frame with
idle instead (see Clocks, resets and initialization).

When the transmit FIFO runs dry inside a frame, the transmitter puts the error
character directly after the last byte it sent, followed by idle, and discards
the rest of the frame as it arrives. The frame is counted as ``UNDERRUN``.

Frames with a launch time are held until the transmit cycle and lane of
their launch time. TT frames, sync frames of every class and the first RC or
BE frame after an entry that sent nothing carry one (see Time-triggered
dispatch). A frame whose launch time has already passed when the
transmitter could start it is sent at once and counted as ``LATE_LAUNCH``.
A frame starts late when its start character is placed in a later transmit
cycle than its launch time, or in the same cycle on a later lane.

A sync frame that would start late is not sent, because its correction field
holds the residence time of its launch time (see Transparent clock). In the
cycle and lane where the transmitter can start it, the transmitter sends the
start character, the six preamble bytes and the SFD, then the error character
(0xFE, control) in the next lane and idle after it, and discards the frame's
bytes as they arrive. No byte of the frame leaves the port. The deficit idle
count treats the error character as the last byte of a frame, as after an
underrun. The frame is counted twice: as ``LATE_LAUNCH`` with zero bytes and
as ``SYNC_LATE`` with its stored length as bytes. It is never counted as
``SENT``. A late frame that is not a sync frame is sent whole and counted as
``LATE_LAUNCH`` and as ``SENT``. A sync frame without a launch time (on the
host output) is never late.

A launch is late when the transmitter is still busy at the launch time with
a frame that the guard did not hold back for that entry, for example a
lower-class frame committed before a time step or set, at an entry within the
longest frame time after it (see Steps, sets and cycle length changes under
Time-triggered dispatch).

The fetch latency is at most 160 ns. It is measured from the core cycle in
which an idle egress port accepts a frame from its dispatcher to the start
character of that frame at the XGMII of an idle transmitter.

Host ports
----------

The host input accepts frames without FCS. A frame shorter than 60 bytes is
padded with zero bytes to 60. Padding comes before classification, so the
padded frame's key is looked up. ``tuser[0]`` on the ``tlast`` beat marks the
frame bad. It is then dropped and counted as ``CODE``. Other ``tuser`` bits are
ignored. ``tready`` is low while the core is in reset or initializing and may
be low at any time for back-pressure. The host input sustains one beat per
core cycle with 60-byte frames.

A beat has a ``tkeep`` error when it is not the last beat and ``tkeep`` is not
0xFF, or when it is the last beat and ``tkeep`` is zero or not of the form
2^n - 1. A frame with a ``tkeep`` error in any beat is dropped and counted as
``CODE``, and none of its bytes is forwarded. A beat with a ``tkeep`` error
counts as eight bytes, so the counted length is eight bytes for every beat but
the last, plus the bytes of the last beat (eight when it has the error), padded
to 60 bytes and cut at 9,212 bytes like any other host frame. A frame cut at 9,212 bytes is counted
as ``CODE`` when a beat up to the cut has a ``tkeep`` error, and as
``OVERSIZE`` otherwise. The beats after the cut are ignored.

The host output delivers frames without FCS. ``tuser[11:0]`` holds the stream
number and ``tuser[15:12]`` the ingress port (8 for the host), constant for the
whole frame. ``tuser[16]`` is set on the ``tlast`` beat of a frame that ended
with an error. That beat carries no frame bytes (``tkeep`` is zero), and the
frame may be shorter than the original. The host output
never drops a frame because of back-pressure.

Classification
--------------

The lookup key is the destination MAC address (the first six bytes of the
frame) together with a VLAN ID. A frame carries an outer tag when bytes 12 and
13 hold TPID 0x8100 or 0x88A8. An inner tag with TPID 0x8100 may follow the
outer tag and is skipped. The VLAN ID is the outer tag's VID, or the ingress
port's default VID when the frame is untagged or the outer VID is zero. The
EtherType follows the tags. A frame with EtherType 0x88B5 is a sync frame.

The key is looked up in a table of up to 4,096 entries, each naming a stream.
The table is written through the register map (insert, delete and lookup
commands). A key that is not present is a miss. A stream's record is read from
the stream table bank of the frame's epoch (the active bank when the frame
arrives). The record holds:

The table is a two-way cuckoo hash of 2 x 512 buckets with four entries
each. The key K is 60 bits, the MAC address in K[59:12] (byte n of the
address, byte 0 first on the wire, in K[12+8n+7:12+8n]) and the VID in
K[11:0]. The bucket of K in way w is the low 9 bits of H_w(K), the remainder
of K(x) x^16 modulo P_w(x) over GF(2), with P_0 = 0x8BB7 and P_1 = 0x1021 (a
16-bit register cleared to zero, fed from K[59] down, without reflection or
final inversion). An insertion takes a free entry of either bucket or moves
up to 16 entries along a random path. A path that would revisit a bucket is
abandoned and another tried. An insertion that finds no path is refused with
``FULL`` and changes nothing. A key is present in one of its two buckets in
every cycle, also while it is being moved, so lookups never miss a present
key. Table commands use the table only in cycles without a lookup, so under a
sustained lookup in every cycle a command waits.

.. list-table:: Hash test vectors
   :header-rows: 1
   :widths: 30 10 15 15 15 15

   * - MAC
     - VID
     - H_0
     - H_1
     - Bucket 0
     - Bucket 1
   * - 01:80:C2:00:00:0E
     - 1
     - 0x80A1
     - 0x3217
     - 161
     - 23
   * - 02:00:00:00:00:01
     - 100
     - 0xC07B
     - 0x1DBF
     - 123
     - 447
   * - FF:FF:FF:FF:FF:FF
     - 4094
     - 0xA0F2
     - 0xFB4D
     - 242
     - 333

.. list-table:: Stream record
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 1
     - The stream exists in this bank.
   * - ``class``
     - 4
     - Traffic class (see below).
   * - ``port_mask``
     - 9
     - Destination ports, bit 8 for the host.
   * - ``pcp_rewrite``
     - 1
     - Rewrite the outer tag's PCP on egress.
   * - ``pcp``
     - 3
     - The PCP written when ``pcp_rewrite`` is set.
   * - ``max_len``
     - 14
     - Largest wire length of a TT frame, FCS included.
   * - ``window_open``, ``window_close``
     - 30 each
     - TT acceptance window in ns within the cluster cycle.
   * - ``rc_interval``
     - 32
     - RC minimum interframe interval in ns.
   * - ``rc_jitter``
     - 32
     - RC jitter allowance in ns.

.. list-table:: Traffic classes
   :header-rows: 1
   :widths: 20 20 60

   * - Class
     - Code
     - Queue
   * - BE0 to BE5
     - 0 to 5
     - Best-effort queues 0 to 5
   * - RC0, RC1
     - 6, 7
     - Rate-constrained queues 6 and 7
   * - TT
     - 8
     - Time-triggered slot of the stream

Admission
---------

Admission handles one frame per core cycle in end-of-frame order. It applies
the checks below in order, and the first that fails decides the drop reason.
A frame that passes every check is forwarded to every port in its port mask.
The switch does not remove the ingress port from the mask.

.. list-table:: Admission checks and ingress counter reasons
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Reason
     - Condition
   * - 0
     - ``FORWARDED``
     - Every check passed.
   * - 1 to 5
     - ``FCS``, ``RUNT``, ``OVERSIZE``, ``CODE``, ``TRUNCATED``
     - Receive status of the frame.
   * - 6
     - ``MISS``
     - The key is not in the table, or the header is shorter than six bytes.
   * - 7
     - ``STREAM_INVALID``
     - The record is not valid in the frame's epoch, its port mask is empty,
       or it is a TT stream routed to the host.
   * - 10
     - ``TT_UNSYNC``
     - A TT frame while the time base is not synchronized.
   * - 9
     - ``TT_LENGTH``
     - A TT frame whose wire length exceeds ``max_len``.
   * - 8
     - ``TT_WINDOW``
     - A TT frame whose arrival, in ns within the cluster cycle, lies outside
       ``window_open`` to ``window_close`` inclusive.
   * - 12
     - ``RC_POLICED``
     - An RC frame that does not conform (see below).
   * - 13
     - ``BE_RATE``
     - A BE frame that the ingress port's rate limit refuses.
   * - 14
     - ``BUFFER``
     - A cell of the frame was refused by buffer admission.
   * - 11
     - ``TT_SLOT_FULL``
     - A TT frame whose slot already holds two frames on every port of its
       mask. A TT frame refused by only some ports is forwarded to the others.
   * - 15
     - ``RX_DROPPED``
     - Counted by the receiver for a frame dropped before the core (bad
       preamble, core not ready). Counted with zero bytes.

Every frame that reaches admission is counted once under its ingress port and
reason, with its stored length as bytes. A frame whose key hit is also counted
under its stream, as accepted or dropped.

RC policing uses virtual scheduling per stream on the low 32 bits of the
arrival time in continuous time (ns), compared as signed 32-bit differences,
so a step or a setting of synchronized time does not change a verdict.
``rc_interval`` plus ``rc_jitter`` must be below 2^30 ns. A stream that is
idle conforms. Otherwise a frame conforms when its arrival is not earlier than
``next - rc_jitter``. A conforming frame sets ``next`` to the later of its
arrival and ``next``, plus ``rc_interval``, and the stream stops being idle. A
frame that does not conform changes nothing. Every stream becomes idle at
initialization and again within 10 ms after its ``next`` has passed, so a
stream that has been silent for any length of time conforms.

The BE rate limit of each ingress port is a token bucket in bytes with
``rate`` in units of 1/65,536 byte per core cycle and ``burst`` in bytes. It is
full at reset and while the limit is disabled. A BE frame is accepted when the
bucket holds at least its stored length, and the frame then takes that many
bytes from the bucket, even if a later check drops it. Each bank of the
configuration has its own bucket per port, and a frame uses the bucket of its
epoch.

A bucket refills by ``rate`` in every core cycle in which its bank is the
active bank, and never beyond ``burst``. The bucket of the other bank keeps
its level, including the fraction of a byte, so a commit or a change of
``ACTIVE_BANK`` neither fills nor empties a bucket. The new active bank
continues from the level that its bucket held, and frames admitted with the
retired bank after an activation still take their bytes from its bucket.

A write of ``BE_BURST`` that lowers the burst below the level cuts the level
to the new burst at once, in either bank. A higher burst, and a write of
``BE_RATE`` that leaves the limit enabled, keep the level, and refilling goes
on at the new values. Because a disabled limit keeps its bucket full, a limit
that is enabled again starts from a full bucket.

Buffer
------

The buffer holds ``CELLS`` cells of 64 bytes. A frame of stored length L uses
ceil(L/64) cells. Buffer admission is charged per cell against the frame's
ingress port and class. A cell is granted while the port and class use fewer
cells than their reserved share. Beyond that, a cell is granted while the use
beyond the reserved share is below the shared threshold and the shared pool
has a cell left. The shared pool is every cell outside the reserved shares
of the nine classes (TT, two RC and six BE) of the nine ingress ports, less
lost cells. When a cell is refused, the frame stores nothing further and
is dropped as ``BUFFER`` at admission. Its cells return to the pool.

A frame's cells return to the pool when the last of its copies has been sent
or discarded, except after a queue link error (see Queue link errors). A copy
counts as sent once its egress port has read the copy's last cell from the
buffer, which can be before the copy's first byte reaches the XGMII. After
any period of exhaustion, when the congestion ends, every cell that is not
lost returns, and forwarding continues at full rate.

The buffer data and the cell links are protected by SECDED. A single-bit error
is corrected and logged. A corrected cell link is written back to both copies
before the read that found it is answered, so it is logged once and a later
single-bit error in the same word is corrected again. A double-bit error in
data ends every copy that reads the affected beat with an error character,
counted as ``ECC_ABORT``, and the frame's cells are still freed. Each read that
finds an error in a data beat is one event, so an error in a multicast frame's
beat is logged once for every copy that reads it. A double-bit error in one
copy of a cell link is repaired from the other copy. When both copies fail, the
cells behind the broken link are lost until the next core reset, and the
lost-cell count shows them.

Queues and egress
-----------------

Each egress port has eight queues, one per RC and BE class. Frames of one
class from one ingress port leave an egress port in the order in which they
arrived. Frames of different ingress ports may interleave in any order that
admission produced. The queues are served in this order: RC0, RC1, BE5, BE4,
BE3, BE2 by strict priority, then BE1 and BE0 by deficit round robin with a
quantum in bytes per port and class. A queue that becomes empty loses its
deficit.

In deficit round robin, BE1 and BE0 take turns while no strict-priority queue
has a frame. A queue that gets the turn adds its quantum to its deficit (a
quantum of zero counts as 1,518 bytes) and sends frames while the deficit
covers the length of its head frame, each frame taking its length from the
deficit. When the head is longer than the deficit, the turn passes and the
deficit is kept. Turns go on while the egress port cannot take a frame. Which
of BE1 and BE0 takes the first turn is free.

A frame is chosen when its egress port can take it, and an egress port takes
a new frame only while at most 248 byte times of earlier frames remain to be
sent (512 bytes on the host port). A frame of a higher class that arrives
while a port is busy therefore waits at most for those bytes and its own fetch
latency. A frame held for its launch time counts with all its bytes until that
time and leaves at line rate from then on.

When a frame's record sets ``pcp_rewrite`` and the frame carries an outer tag,
the PCP field of that tag (bits 7:5 of byte 14) is replaced on egress. Nothing
else in a frame is changed, except the correction field of sync frames.

.. list-table:: Egress counter kinds
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Kind
     - Counted when
   * - 0
     - ``SENT``
     - A frame's terminate character reached the XGMII (the host output: the
       frame was handed to the output).
   * - 1
     - ``ECC_ABORT``
     - A frame was ended with an error character for an uncorrectable buffer
       error.
   * - 2
     - ``TT_LATE``
     - A TT frame was discarded because its target cycle had passed.
   * - 3
     - ``RESET_DROP``
     - A frame was discarded, or cut on the wire, because the transmitter was
       in reset. Its stored length is counted as bytes.
   * - 4
     - ``LATE_LAUNCH``
     - A frame with a launch time started late (counted with zero bytes).
   * - 5
     - ``QUEUE_DISCARD``
     - Frames discarded after a queue link error (frames only).
   * - 6
     - ``SCRUBBED``
     - A TT frame was discarded because its stream no longer routes to the
       port.
   * - 7
     - ``GAP_DROP``
     - A lower-class head frame was discarded because it fits no usable gap.
   * - 8
     - ``TT_EMPTY``
     - A TT entry was handled and sent no frame (zero bytes).
   * - 9
     - ``UNDERRUN``
     - A frame was ended with an error character because the transmit FIFO
       ran dry. Such a frame is never counted as ``SENT``. Its stored length
       is counted as bytes.
   * - 10
     - ``SYNC_LATE``
     - A sync frame that would have started late was replaced on the wire by
       a start, preamble, SFD and error character (see XGMII transmit). It is
       also counted as ``LATE_LAUNCH`` and never as ``SENT``. Its stored
       length is counted as bytes.

Queue link errors
~~~~~~~~~~~~~~~~~

A queue's frames are chained through the queue link RAM of its egress port,
and the link of a frame is read when that frame leaves the head of the queue.
A single-bit error in the link is corrected and logged. A double-bit error
discards every frame behind the broken link, which is every frame of the queue
except the head frame whose link was read. The head frame is sent as usual,
and a frame that reaches the queue after the error has been found is kept.

The discarded frames cannot be freed, because their handles were held only in
the broken chain. Each queue therefore counts, per ingress port, the cells of
every frame it holds, unicast or multicast. When a queue is discarded, these
cells are handled in one step per ingress port that has any. Each step
returns the cells' admission charge to that ingress port and the queue's
class, taken from the shared charge first as for a freed frame, and adds the
same number of cells to ``LOST_CELLS``. A step waits while a freed frame is
waiting to return its charge, and steps of different egress ports are taken
in turn. ``FREE_CELLS`` does not change.

A discarded copy of a multicast frame sends no release, because its handle is
lost, so the frame's reference count never reaches zero and its cells are
kept until the next core reset. Its other copies are sent from those cells and
released as usual. The frame is counted by the step of the queue that
discarded its copy, whatever its other destinations are, and it is counted
once when only one of its copies is discarded.

.. list-table:: Effects of a queue discard
   :header-rows: 1
   :widths: 32 68

   * - Register or counter
     - Change
   * - Egress counter ``QUEUE_DISCARD`` of the port
     - Frames increased by the number of discarded frames. Bytes unchanged.
   * - ``ECC_UNCORR_COUNT`` of RAM 3
     - Increased by 1.
   * - ``ECC_FIRST`` (if not valid) and ``ECC_LAST`` of RAM 3
     - ``ADDRESS`` is 8,192 times the egress port plus the head frame's
       handle, ``UNCORR`` and ``VALID`` are set.
   * - ``IRQ_STATUS``
     - ``ECC_UNCORR`` bit 3 and ``QUEUE_DISCARD`` are set. ``CELLS_LOST`` is
       set by each step that increases ``LOST_CELLS``.
   * - ``LOST_CELLS``
     - Increased by the cells of every discarded frame.
   * - Admission charge of ingress port i and the queue's class
     - Reduced by the cells of the discarded frames from port i.
   * - ``FREE_CELLS``
     - Unchanged.

The cells in use are those of frames that hold cells of the buffer and have
not been counted by a step: frames being received, stored frames with a copy
queued or being sent, frames whose cells are on their way back to the free
lists, and discarded frames whose steps are pending. In every cycle

   ``FREE_CELLS`` + ``LOST_CELLS`` + cells in use = ``CELLS`` (8,192).

A multicast frame that has lost a copy is counted in ``LOST_CELLS`` from the
step on, while its other copies may still be queued or being sent from its
cells, and it is not among the cells in use during that time. A step moves
its cells from the cells in use to ``LOST_CELLS`` in one cycle. Note that
``FREE_CELLS`` and ``LOST_CELLS`` are read in separate accesses, so a check of
the sum against a model must take the two reads in a period without
allocation, freeing or steps, such as after the traffic has stopped and every
stored frame has been sent.

Lost cells come back only with a core reset. They are taken from the shared
pool, while every reserved share stays usable. To restore the full buffer,
software stops every source of frames to the switch, waits for one cluster
cycle length plus 1 ms so that every stored frame has been sent, has the core
reset asserted, waits for ``STATUS.READY`` and writes the configuration again.
``LOST_CELLS`` then reads zero and ``FREE_CELLS`` reads 8,192.

Double fault
^^^^^^^^^^^^

A multicast frame can be discarded in two queues when two uncorrectable queue
link errors, on different egress ports, each discard a queue that holds one of
its copies. Both steps count the frame, so its cells are added to
``LOST_CELLS`` twice and its charge is returned twice. The buffer limits the
outcome as follows:

* A step adds at most ``CELLS`` - ``FREE_CELLS`` - ``LOST_CELLS`` cells to
  ``LOST_CELLS``.
* When a freed frame's cells return to the free lists and ``FREE_CELLS`` plus
  ``LOST_CELLS`` would exceed ``CELLS``, ``LOST_CELLS`` is reduced to
  ``CELLS`` - ``FREE_CELLS`` in the same cycle.
* A returned charge never takes the shared or reserved charge of a port and
  class below zero. The part of a return that exceeds the charge is dropped.

``LOST_CELLS`` therefore never exceeds ``CELLS`` - ``FREE_CELLS``, and it can
decrease only after this double fault. While other frames are in use, it can
exceed the cells that can no longer be freed by up to the smaller of the
twice-counted frame's cells and the cells in use, and the sum in the equation
above exceeds ``CELLS`` by the same amount. The admission charge of the frame's ingress port
and class can read too low by up to the smaller of the frame's cells and the
cells that port and class hold, so it can be granted as many cells beyond its
share. ``LOST_CELLS`` is exact again once no cells are in use, and the charge
once its port and class hold no cells. Neither limit takes effect unless a
frame has been counted twice.

Time
----

Synchronized time is a 64-bit count of nanoseconds with 32 fractional bits. It
advances every core cycle by the increment register (32.32 ns), whose reset
value 0x1_BD37_A6F5 matches a 575 MHz core clock. It can be read atomically and
set through the register map. The cluster cycle length (up to 10^9 ns, reset
value 1,000,000 ns) divides time into cluster cycles, and cycle n starts at n
times the length.

.. include:: schedule.rst

.. include:: sync.rst

Registers
---------

.. include:: registers.rst

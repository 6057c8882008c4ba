Synchronization
---------------

The switch keeps its synchronized time aligned with up to eight sync masters.
Each master sends one sync frame per integration cycle. The ingress ports turn
every such frame into a reading, the offset of the master's time against the
switch's own time. The synchronization unit collects at most one reading per
master in each integration cycle, forms a fault-tolerant average when the
cycle closes, and corrects the time base with a step or, once synchronized,
with a rate adjustment alone. Synchronization runs while ``CONTROL.SYNC_ENABLE``
is 1. While it is 0 the time base runs free at the ``INCREMENT`` rate and
counts as synchronized, and the unit collects and counts nothing.

Sync frame format
~~~~~~~~~~~~~~~~~

A sync frame is an Ethernet frame with EtherType 0x88B5 after zero, one or two
VLAN tags, under the same tag rules as the classifier (outer TPID 0x8100 or
0x88A8 at bytes 12 and 13, inner TPID 0x8100 directly after an outer tag). The
payload starts at byte P of the frame, where P is 14 untagged, 18 with one tag
and 22 with two. Multi-byte fields are big-endian.

.. list-table:: Sync payload
   :header-rows: 1
   :widths: 14 24 62

   * - Bytes
     - Field
     - Contents
   * - P
     - ``type``
     - 0x01 for a sync frame. A frame with any other value is an ordinary
       frame.
   * - P+1
     - ``master``
     - Master identifier 0 to 7 in bits 2:0. Bits 7:3 must be zero.
   * - P+2 to P+3
     - reserved
     - Must be zero.
   * - P+4 to P+7
     - ``int_cycle``
     - Integration cycle number, modulo 2^32.
   * - P+8 to P+15
     - ``master_ns``
     - The master's own time in ns when it sent the frame.
   * - P+16 to P+23
     - ``correction``
     - Accumulated transparent-clock correction in ns x 2^16, two's
       complement.

A frame is a sync frame when its EtherType is 0x88B5, byte P is 0x01 and its
stored length is at least P + 24 bytes. A sync frame whose bits 7:3 of byte
P+1 or whose reserved bytes are not zero is malformed. A malformed frame is
counted and gives no reading, but it is forwarded and corrected like any other
sync frame. Sync frames are forwarded as their stream says, in any class, and
every sync frame that leaves an XGMII port leaves with a launch tag and a
corrected ``correction`` field (see Transparent clock).

Ingress handling
~~~~~~~~~~~~~~~~

Every sync frame has its ``correction`` field replaced before its bytes are
written to the buffer. The stored value is the received value minus the
frame's arrival time in continuous time (ns) times 2^16, modulo 2^64. The
arrival time is the same stamp conversion that gives the frame's synchronized
arrival time, so it has the resolution and error given under XGMII receive in
the interface specification. The field is edited in every sync frame,
malformed or not, whatever the frame's receive status or lookup result. A sync
frame from the host input is handled in the same way, with the time of its
first beat as its arrival time.

A sync frame that ends with receive status ``OK`` and whose lookup hits passes
a record to the synchronization unit when it leaves the ingress port, whether
or not admission later forwards it. The record holds the ingress port, the
stream, the ``master``, ``int_cycle``, ``master_ns`` and ``correction`` fields
as received, the malformed flag and the frame's arrival time in synchronized
time. Each ingress port keeps a queue of two records, and the nine queues are
served round-robin, one record per core cycle. A port whose queue is full
holds its next end-of-frame record until there is room, so no record is lost.
A record reaches the unit within 40 core cycles after the frame leaves its
ingress port when no other port competes.

An ingress port keeps the payload fields of at most four sync frames, from the
frame's header to its end record. While it keeps four, the port accepts no
start of a further frame, which can hold back a host input that sends sync
frames back to back.

Readings
~~~~~~~~

A record gives the reading

    offset = master_ns + floor(correction / 2^16) + delay - ingress_ns

computed modulo 2^64 and taken as a signed 64-bit number of ns, where
``delay`` is the link delay configured for the record's master identifier and
``ingress_ns`` is the arrival time in synchronized time. A positive offset
means that the master is ahead of the switch.

Each master identifier m has a configuration (``SYNC_MASTER_CONFIG`` and
``SYNC_MASTER_DELAY``): an enable bit, the ingress port and the stream on which
its frames must arrive, and its link delay in ns. The link delay covers the
path from the master's send point to the switch's receive stamp, less the
residence time that transparent clocks on the path have already added to
``correction``.

A record is checked in the order below. The first check that fails decides the
reason under which the record is counted, and the record is then ignored. A
record that passes every check is accepted. It is counted under its master
(``SYNC_MASTER_ACCEPTED``), its offset is shown in ``SYNC_MASTER_OFFSET``
(saturated to a signed 32-bit value) and it joins the open collection.

.. list-table:: Record checks
   :header-rows: 1
   :widths: 8 16 76

   * - Order
     - Reason
     - Fails when
   * - 1
     - ``STEP``
     - The record reaches the unit less than 8,192 ns (continuous time) after
       a step or set of synchronized time took effect, or a step or set took
       effect in or after the core cycle in which the ingress port accepted
       the first word or beat of the record's frame.
   * - 2
     - ``MALFORMED``
     - The frame is malformed.
   * - 3
     - ``SOURCE``
     - The master identifier is not enabled, or the record's ingress port or
       stream differs from the identifier's configuration.
   * - 4
     - ``CYCLE``
     - Past coldstart only. ``int_cycle`` differs from the number of the open
       collection.
   * - 5
     - ``WINDOW``
     - Past coldstart only. The offset is below -``SYNC_WINDOW`` or above
       ``SYNC_WINDOW``.
   * - 6
     - ``DUPLICATE``
     - The open collection already holds an accepted reading of the same
       master identifier.

Past coldstart means the ``INTEGRATING`` and ``SYNCHRONIZED`` states. The first
check makes sure that no reading mixes times from before and after a step,
because a frame is stamped at its start and may end after the step. An XGMII
frame lasts at most about 7.4 us, so the 8,192 ns period alone covers it. A
frame on the host input can pause for any length of time between beats, so a
host sync frame whose input pauses across a step or set is also counted under
``STEP``, however long the pause.

Integration cycles
~~~~~~~~~~~~~~~~~~

Integration cycles are delimited by the switch's own synchronized time alone,
so no frame can open or close one. With cycle length L (``SYNC_CYCLE_LEN``)
integration cycle c starts at time c x L, like the cluster cycles. A master
sends the sync frame of cycle c at its own time c x L or shortly after, with
``int_cycle`` set to c modulo 2^32. Collection c closes in the core cycle after
the first one in which synchronized time is at or past c x L + D, where D is
``SYNC_CLOSE_DELAY``. D must cover the master's send offset, the link delay,
the residence time of switches on the path and the 40 core cycles above. The
number of the open collection is c modulo 2^32, shown in ``SYNC_COLLECTION``.

A record joins the collection that is open when it reaches the unit. A record
that reaches the unit within eight core cycles of a close may join either of
the two collections, so tests keep frames clear of that point.

Every integration cycle is closed once. The close points are worked out
again, and the open collection is emptied, when synchronization is enabled and
when a step or set of synchronized time takes effect. The work takes at most
100 core cycles, during which no collection closes. It starts from a mark m,
and the next close is the first point of the form c x L + D after m. When m is
below D, this is D itself, the close of collection 0.

When synchronization is enabled, m is the synchronized time at which the work
started. After a step or set, m also depends on the last close before it. Let
t be the synchronized time at which the step or set took effect and e the
continuous time in ns from the core cycle of that close to the core cycle of
t, so that the close lies at t - e in the new time. The mark is

    m = t + max(0, D - e)

and the next close is never less than D after the last one. The masters send
the frames of cycle c from c x L on, so a cycle that starts at or before
t - e counts as collected by that close, and it is not closed again.
Frames of such a cycle that were still on their way at that close join the
next collection and are checked there like any other record.
A step or set made before the first close since ``SYNC_ENABLE`` last changed
from 0 to 1 leaves m = t. A close point within 8 ns of m may be taken or
passed over, so tests keep steps clear of that point.

For a step of s ns made at the close of collection c, this gives the
following next close. A step back by less than D, or forward by less than
L - D, is followed by the close of collection c + 1 at (c + 1) x L + D in the
new time. After a step back by D or more, the next close has the number c or
a lower one, because the frames of that cycle are sent after the close that
made the step. A step forward by L - D or more passes over the numbers of the
cycles whose frames that close already held. ``SYNC_COLLECTION`` shows the
number of the next close in every case.

The step of a close takes effect 38 core cycles after the close, unless the
reconfiguration controller holds it (see Steps). L must be at most 10^9 ns
and at least D + 16,384 ns, so that a step made at a close has taken effect
and settled before the next cycle's frames arrive. ``SYNC_CYCLE_LEN`` and
``SYNC_CLOSE_DELAY`` can be written only while ``SYNC_ENABLE`` is 0, and a
write while it is 1 is refused (see the register map). The settings therefore
never change while records are checked.

Fault-tolerant average
~~~~~~~~~~~~~~~~~~~~~~

At a close the collection holds n accepted readings r_i, at most one per
master identifier. The collection is usable when n is at least
``SYNC_LIMITS.MIN_MASTERS`` and the spread check below passes. A collection
that is too small is counted in ``SYNC_SHORT``, and one that fails the spread
check in ``SYNC_SPREAD``.

When n is 4 or more, the lowest reading and the highest reading are dropped,
and k = n - 2 readings are kept. Otherwise all k = n readings are kept. The
lowest reading is the one with the smallest value and, among equal values, the
lowest master identifier. The highest is the one with the largest value and,
among equal values, the highest master identifier, so two different readings
are always dropped. With at most one faulty master among them, the switch
follows the mean of the kept readings, which lies within half the correct
masters' spread of their midpoint.

The reference ``ref`` is the kept reading with the lowest master identifier.
Every kept reading gives d_i = r_i - ref, and the spread check fails when any
d_i is below -2^21 or at or above 2^21 ns. Then, with S the sum of the kept
d_i and R[k] from the table,

    A = floor(S x R[k] / 2^8)

is the mean of the d_i in units of 1/256 ns, and the average offset is
o = ref + A / 256 ns. No divide is used.

.. list-table:: Reciprocal table
   :header-rows: 1
   :widths: 20 80

   * - k
     - R[k], round(2^16 / k)
   * - 1
     - 65,536
   * - 2
     - 32,768
   * - 3
     - 21,845
   * - 4
     - 16,384
   * - 5
     - 13,107
   * - 6
     - 10,923

The step of a collection is floor(o + 1/2) ns. The servo uses o in units of
1/256 ns as the signed 32-bit value o8 = ref x 256 + A, saturated to
-2^31 and 2^31 - 1. ``SYNC_OFFSET`` shows o8 of the last usable collection.

Servo
~~~~~

The time base adds base + a to synchronized time every core cycle, where base
is the ``INCREMENT`` register and a is the signed rate adjustment in units of
2^-32 ns per core cycle (``SYNC_RATE``). With P = ``SYNC_GAIN.KP_SHIFT`` and
I = ``SYNC_GAIN.KI_SHIFT`` the two terms of a usable collection are

    term(x) = floor(o8 x 2^16 / 2^x), saturated to -2^31 and 2^31 - 1

taken with x = P and x = I. The integral part aI is held between collections.
A servo update sets

    aI = clamp(aI + term(I))
    a = clamp(aI + term(P)) in ``SYNCHRONIZED``, a = aI in ``INTEGRATING``

where clamp limits a value to -``SYNC_RATE_LIMIT`` and ``SYNC_RATE_LIMIT``.
The sums are exact before the clamp. A collection that is not usable leaves
aI and a unchanged. The new increment is used from at most ten core cycles
after the close's result. With L = 50,000 ns the reset gains P = 9 and I = 10
correct about a quarter of an offset per cycle through the rate.

State machine
~~~~~~~~~~~~~

The state is shown in ``SYNC_STATUS.STATE``. The time base counts as
synchronized while ``SYNC_ENABLE`` is 0 or the state is ``SYNCHRONIZED``.
Every change of state sets ``IRQ_STATUS.SYNC_STATE``. A close is good when its
collection is usable and -``SYNC_PRECISION`` <= o <= ``SYNC_PRECISION`` (in
ns). Two counters of consecutive closes, GOOD and BAD, are shown in
``SYNC_STATUS`` and cleared on every change of state.

.. list-table:: States
   :header-rows: 1
   :widths: 18 12 70

   * - State
     - Code
     - Behaviour
   * - ``COLDSTART``
     - 0
     - Entered at reset, when ``SYNC_ENABLE`` is 0, and from ``INTEGRATING``.
       aI and a are 0. No ``CYCLE`` or ``WINDOW`` check applies. A usable
       close steps by its step and enters ``INTEGRATING``.
   * - ``INTEGRATING``
     - 1
     - A usable close steps by its step and updates the servo. A good close
       adds one to GOOD, and a usable close that is not good clears GOOD.
       When GOOD reaches ``SYNC_LIMITS.SYNC_CYCLES`` the state becomes
       ``SYNCHRONIZED``. A close that is not usable adds one to BAD and clears
       GOOD, and a usable close clears BAD. When BAD reaches
       ``SYNC_LIMITS.LOSS_CYCLES`` the state becomes ``COLDSTART``.
   * - ``SYNCHRONIZED``
     - 2
     - No step is made. A usable close updates the servo. A good close clears
       BAD, and any other close adds one to BAD. When BAD reaches
       ``SYNC_LIMITS.LOSS_CYCLES`` the state becomes ``LOST``.
   * - ``LOST``
     - 3
     - aI and a keep their values (holdover). No ``CYCLE`` or ``WINDOW``
       check applies. A usable close steps by its step and enters
       ``INTEGRATING``.

Clearing ``SYNC_ENABLE`` enters ``COLDSTART`` at once from any state, with a
and aI set to 0, so the time base returns to the ``INCREMENT`` rate. A step of
zero ns is not made and is not counted in ``SYNC_STEPS``, and the state changes
as if it had been. The close that leaves ``COLDSTART`` or ``LOST`` steps only
and makes no servo update. GOOD counts only in ``INTEGRATING`` and BAD only in
``INTEGRATING`` and ``SYNCHRONIZED``, so both read 0 in the other states. A field of
``SYNC_LIMITS`` that is written as 0 acts as 1.

Steps
~~~~~

A step adds a signed number of ns to synchronized time, and a set
(``TIME_SET``) replaces it. Both take effect in one core cycle, shown on the
time bus as the ``stepped`` pulse. Continuous time advances by the same
increment as synchronized time, the servo's rate adjustment included, and never
steps. After a step or set the cluster cycle number and the ns within the cycle
are worked out again (``STATUS.CYCLE_VALID`` is 0 for up to 80 core cycles),
the time bridges take fresh observations, the synchronization unit empties its
open collection, ignores records for 8,192 ns and works out its close points
again. A step leaves the rate unchanged.

Synchronized time counts modulo 2^64 ns. A step or set that would take it
below 0 or past 2^64 - 1 wraps by 2^64, so a step back by more than the
current time leaves it just below 2^64. The cluster cycle position is always
that of the time as held, with cycle number floor(t / L) modulo 2^32 and
t mod L ns within the cycle, where L is ``CYCLE_LEN``. When the time runs past
2^64 - 1 and continues from 0, the wrap is handled as a step to the new time,
except that the time bridges keep their observations, so cluster cycle 0 and
integration cycle 0 start at the wrap. The cycles before it end early unless their length divides 2^64. The
synchronization unit takes its mark modulo 2^64 and works out the close point
from it. A close point that lies at or past 2^64, or that follows a mark that
wrapped, is never reached, and ``SYNC_COLLECTION`` shows its number until the
wrap places the next close.

While the reconfiguration controller holds steps (from shortly before the
commit point of an armed commit until just after its epoch flip, in the core
cycles given under Cycle timing), a step or set requested by
the synchronization unit or through ``TIME_SET`` waits. It is passed on in the
first cycle in which the hold is off and then takes effect with the usual
latency. When both a set and a step are waiting, or are
requested in the same cycle, the set takes effect and the step is dropped. A
later set replaces a waiting one. The synchronization unit requests at most
one step per close, so a step never waits behind another step.

Reset
~~~~~

A core reset returns every synchronization register to its reset value, the
state to ``COLDSTART`` and every counter to zero. The counters are 32 bits
wide and wrap.

Transparent clock
~~~~~~~~~~~~~~~~~

The switch is a one-step transparent clock. Every sync frame that leaves an
XGMII port carries a launch time, and the egress port adds that launch time in
continuous time (ns) times 2^16 to the frame's ``correction`` field, modulo
2^64. Since the ingress port has already subtracted the arrival time, the
field leaves as the received value plus the residence time, launch minus
arrival, in units of 2^-16 ns. Both times refer to the start character, and
both are continuous time, so a step of synchronized time while the frame is
inside the switch does not change the residence time.

The egress port finds the field from the frame's own bytes as it leaves, under
the tag rules of the sync frame format: bytes 30 to 37 without a tag, 34 to 41
with one tag and 38 to 45 with two. The addition is in whole ns, so the last
two bytes of the field (the fraction) leave unchanged. The PCP rewrite of the
outer tag is made in the same pass, and the FCS is generated over the edited
frame. Whether a frame is a sync frame is decided at ingress, so the egress
port edits exactly the frames that the ingress port edited.

The launch time of a TT sync frame is its entry's time, and that of a sync
frame in an RC or BE queue is its projected start. A sync frame that would
start later than its launch time would carry a correction short by the
lateness, so the transmitter replaces it on the wire by a start, preamble,
SFD and error character, and it is counted as ``LATE_LAUNCH`` and
``SYNC_LATE`` (see XGMII transmit). Every sync frame that leaves an XGMII port
whole therefore started at its launch time. Sync frames delivered on the host
output carry no launch time and are not edited, so they keep the stored value
of the field.

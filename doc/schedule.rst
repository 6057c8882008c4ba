Time-triggered dispatch
-----------------------

Every MAC port has its own dispatcher, which sends the TT frames of its port at
the times given by a cyclic dispatch table and fills the time between them with
RC and BE frames. A guard keeps every lower-class frame clear of the next TT
entry, so the transmitter is idle when a TT frame is due. The host port has no
dispatch table, and TT streams are never routed to it.

Dispatch tables
~~~~~~~~~~~~~~~

Each MAC port holds two banks of ``DISPATCH_ENTRIES`` entries (1,024 in the
production configuration). An entry names a stream and an offset within the
cluster cycle. The entries of a bank are used in index order from 0 to the
bank's length minus one, and the validator requires their offsets to be sorted.

.. list-table:: Dispatch table entry
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - ``offset``
     - 30
     - Entry time in ns after the start of the cluster cycle.
   * - ``stream``
     - 12
     - Stream whose slot the entry serves.
   * - ``next_cycle``
     - 1
     - Set by the validator, written as 0 by the host. It is 1 when the entry
       sends frames that arrived in the previous cluster cycle.

.. list-table:: Per port and bank
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Meaning
   * - ``length``
     - Number of entries in use, 0 to 1,024, written by the host. A bank of
       length 0 dispatches nothing.
   * - ``largest_gap``
     - Largest usable gap of the table in ns, recorded by the validator. All
       ones, the reset value, means no limit.

The table used for cluster cycle c is the one of the bank of cycle c (see
Epoch state under Reconfiguration), so all ports change tables at the same
cycle boundary.

Entry time and the dispatch lead
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The entry time of an entry used in cluster cycle c is T = c x L + offset, in
synchronized ns, where L is the cluster cycle length. The dispatcher handles
each entry when synchronized time reaches T minus the dispatch lead of 256 ns,
and at most 64 ns after that unless it is still serving an earlier entry. It
handles the entries of one cycle in index order, then continues with entry 0 of
the next cycle, so a table of one entry is handled once in every cycle. The
lead is larger than the fetch latency bound of 160 ns, which leaves the slot
lookup and the egress port's acceptance of the frame inside the lead.

TT dispatch runs while the schedule is started and the cycle position of the
time base is valid (``CYCLE_VALID``). The cluster cycle must then be at least
512 ns long.

The dispatcher serves one entry at a time, and an entry whose frame the egress
port cannot take yet holds it. This happens when the transmitter is still busy
with a frame that the guard did not cover, for example one committed before a
step. The entries that come due meanwhile wait and are handled in index order
as soon as the dispatcher is free, however late. Once the seek that follows a
start or a step has ended, no entry is passed over. A frame sent by a late
entry starts as soon as the transmitter is free and is counted as
``LATE_LAUNCH`` and ``SENT``, or as ``LATE_LAUNCH`` and ``SYNC_LATE`` for a
sync frame, as described under XGMII transmit. An entry handled more than one
cluster cycle after T gets a launch time a whole number of cycles later than T,
which has also passed, so its frame is treated in the same way.

Target cycle
~~~~~~~~~~~~

Admission stores every accepted TT frame in the slot of its stream on each
port of its mask, together with its admission cycle, the cluster cycle number
of its arrival time (arrival time divided by L, rounded down). A slot holds two
frames in admission order, and a third frame is dropped at admission as
``TT_SLOT_FULL``.

An entry of cycle c with ``next_cycle`` n serves the target cycle t = c - n.
The validator sets ``next_cycle`` to 1 exactly when the entry's offset is below
the stream's ``window_open``, because such an entry precedes the window's
interval and can only send a frame that arrived in the previous cycle. An entry
placed after the interval sends the frame that arrived in its own cycle.

When an entry is handled, the frames of its stream's slot on that port are
compared with t, oldest first, as signed 32-bit differences:

.. list-table:: Slot service
   :header-rows: 1
   :widths: 30 70

   * - Oldest frame
     - Outcome
   * - Admission cycle before t
     - The frame is discarded and counted as ``TT_LATE`` with its stored
       length. The next frame of the slot is then compared in the same way.
   * - Admission cycle equal to t
     - The frame is sent with launch time T. Only this one frame is sent.
   * - Admission cycle after t, or no frame
     - Nothing is sent and the entry is counted as ``TT_EMPTY`` with zero
       bytes. The frames stay in the slot.

An entry therefore sends at most one frame, discards at most two, and is
counted as ``TT_EMPTY`` whenever it sends nothing, also after discarding late
frames. A sent frame is counted by the egress port as usual (``SENT``, or
``LATE_LAUNCH`` and ``SENT`` if its transmitter was still busy at T). Its start
character leaves the XGMII within 6.4 ns of T, and the egress editor uses the
same instant in continuous time for the correction field of a TT sync frame.

Lower classes and the guard
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Between entries the dispatcher serves RC and BE frames in class order as
described under Queues and egress. It projects the wire in continuous time,
with these quantities:

.. list-table:: Guard terms
   :header-rows: 1
   :widths: 18 82

   * - Term
     - Value
   * - W(len)
     - Wire time of a frame of stored length len: 0.8 ns per byte of
       len + 12 (preamble, SFD and FCS), rounded up to a whole ns.
   * - G
     - Largest interframe gap, 15 bytes or 12 ns.
   * - E
     - Launch-time error, 8 ns.
   * - P
     - Projected end of the last frame committed to the port, plus G.
   * - S
     - Projected start of a lower-class frame, the later of P and the
       decision time plus the fetch latency bound of 160 ns.
   * - T_next
     - Entry time of the earliest entry that is not yet resolved.

A lower-class frame is committed only if S + W(len) + G + E is not later than
T_next. S may be up to 24 ns later than stated above, because the projection
reads time a few cycles old, and it may be earlier when the dispatcher can
bound the egress port's backlog more tightly, but it is never earlier than the
true start of the frame on the wire. T_next is carried into continuous time to
the whole ns. When the fractions of synchronized and continuous time differ,
after a time set or while the rate is corrected, this image can alternate
between two adjacent values. The dispatcher then keeps the earlier one and
moves it only when T_next moves by more than 1 ns, so the guard may be up to 1
ns stricter, and the rounding alone never holds lower classes back. An entry
of cluster cycle c + 3 or later, where c is the current cycle, is guarded as
if it were in cycle c + 2 at its own offset. The seek after a start leaves
such an entry when the cluster cycle is shorter than the activation margin. A
frame that does not fit waits, and no frame of another queue is sent in its
place. A lower-class sync frame gets the launch time S, which the guard
already covers.

An entry is resolved when its frame is committed to the egress port, and P then
becomes T + W(len) + G with the TT frame's length, so the TT frame's own wire
time and gap count for the frames after it. An entry that sends nothing is
resolved when it is handled, and P then becomes at least T + E. The first
lower-class frame committed after it, while T + E is still ahead, carries S as
its launch time, so it is held until then and cannot leave before T. The entry
time is therefore kept free of lower classes whether or not a frame was found,
and a frame that fits the largest usable gap always finds room after an empty
entry. While TT dispatch does not run there is no T_next and lower classes run
at line rate, except that a running schedule holds them while the cycle
position is not valid and through the seek that follows (see Steps, sets and
cycle length changes).

While the table of the current cycle is empty, the start of the next cycle
less 64 ns takes the place of T_next, because a commit can give the next cycle
entries. The gap drop below then uses the cycle length less 128 ns as the
largest usable gap.

Because the decision time depends on the egress port, which lower-class frames
leave just before an entry and which just after it is not specified. That
order is free within the rule above. The terminate character of every
lower-class frame that leaves before an entry reaches the XGMII no later than
T - G - E.

Gap drop
~~~~~~~~

While TT dispatch runs, a lower-class frame at the head of its queue is
discarded and counted as ``GAP_DROP`` with its stored length when
W(len) + G + E is larger than ``largest_gap`` of the port's active bank. Such a
frame could never pass the guard, and it would block its queue. The check
applies to every queue head, including frames queued before an epoch change,
and it is made ahead of class selection, so a dropped frame takes nothing from
a deficit. While a head is being dropped no lower-class frame is committed on
that port. With ``largest_gap`` all ones no frame is dropped.

Scrubbing
~~~~~~~~~

A scrubber sweeps the streams 0 to ``STREAMS`` - 1 without pause, reading each
record from the active bank in cycles that lookups and table commands leave
free. For every MAC port for which the record is not a valid TT stream with
that port in its mask, it empties the stream's slot on that port. The frames
are discarded and counted as ``SCRUBBED`` with their stored length. A record
read before an epoch change is not used after it, and its stream is checked
again in the next sweep. A sweep takes about four core cycles per stream, 30 us
for 4,096 streams, when the slots are otherwise idle. The frames of a stream
that is deleted or rerouted while buffered are discarded within 100 us.

Steps, sets and cycle length changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A step or a setting of synchronized time, or a new cycle length, makes the cycle
position invalid until the time base has recomputed it. No entry is handled in
that time. When the position is valid again, the dispatcher seeks from entry 0
of the current cycle, reading one entry per core cycle, to the first entry
whose handling time (T minus 256 ns) has not yet been reached when it is read.
The entries passed over are neither sent nor counted. Their frames stay
in the slots and are discarded as ``TT_LATE`` by the stream's next entry,
normally in the following cycle. A seek through a full table takes about
1.8 us, so entries due up to 2 us after the position becomes valid may be
passed over. The seek that follows a start of the schedule passes over more
entries, as described under Stopped and unsynchronized operation.

While the schedule runs, no lower-class frame is committed on a port from the
core cycle after its dispatcher sees the position become invalid until the seek
that follows has ended, and the guard then runs against the first entry to be
handled. An entry handed over before the step keeps its place as the earliest
entry that is not resolved, and its frame is still sent. Lower classes wait for
the invalid position, up to 80 core cycles, and for the seek. This is at most
2,100 ns after a step, a set or a length change that no other follows within
that time, and each further one starts the wait again. Every entry handled after
the seek is therefore guarded against every lower-class frame committed after
the step, set or change.

A frame handed to its egress port before a step keeps the launch time that it
was given, in the time before the step. The launch time S of a lower-class frame
is projected in continuous time and carried into synchronized time in the core
cycle in which its egress port accepts the frame, so a step, set or length
change between the two does not move it, and none holds lower classes while the
schedule is stopped. A lower-class frame committed before the position became
invalid was guarded against the entries of the old timeline, and it keeps its
place on the wire. Such a frame can keep the transmitter busy
for the wire time of the longest lower-class frame (7,383 ns for 9,216 bytes)
plus the egress backlog and the fetch latency, counted from the core cycle in
which the position became invalid. An entry handled after the seek whose entry
time falls in that time can find the transmitter busy. Its frame then starts
late and is counted as ``LATE_LAUNCH``, and a sync frame is cut and counted as
``SYNC_LATE``, as described under XGMII transmit. Unlike the seek after a start,
this seek does not pass over the entries within the activation margin, because
only frames committed before the step can delay them. The margin is longer than
that busy time, so an entry due 12,288 ns or more after the position becomes
valid again is handled as usual, and the frame that it sends starts within 6.4
ns of its entry time and is not counted as ``LATE_LAUNCH``, whatever lower-class
load the port carried before the step.

A backward step can leave frames whose admission cycle lies after the target
cycle of the entries that follow. They stay in their slots until an entry of
their cycle sends them, and meanwhile further frames of the stream may find the
slot full.

The cycle position of a frame is the cluster cycle number and the ns within the
cycle of its arrival time. The ingress port takes the time, the cycle fields
and whether the position is valid from the time bus in the core cycle in which
the start word leaves the receive FIFO. It converts the frame's start stamp to
synchronized time in that timeline, and the conversion ends 9 core cycles
later. When the position was valid, the frame takes its position from the
cycle fields. Otherwise the position is worked out from the arrival time t (in
ns) and the cycle length L that the time bus shows as the conversion ends:

    cycle number = floor(t / L) mod 2^32,    ns within the cycle = t mod L,

both 0 when L is 0. This is the position that the time base gives for the same
time, so a step, set or length change made after the conversion does not move
the frame.

The time bus marks the position invalid 2 core cycles after the clock edge that
writes ``CYCLE_LEN`` and shows the new length 3 core cycles after it. A frame
whose start word leaves the receive FIFO after the position became invalid is
therefore divided by the new length. A frame whose position was already invalid
and whose conversion ends 1 or 2 core cycles after the write is still divided
by the previous length, and after a write from 0 it is placed at cycle 0, ns 0.

Each ingress port places its frames in start order. A frame converted on an
invalid position is placed 24 core cycles after its conversion, in one of four
divider lanes. A frame converted on a valid position is placed in the core cycle
after its conversion, or in the core cycle after the frame ahead of it if that
one is placed later. No frame is placed more than 24 core cycles after its
conversion. Its lookup and its end record go on only once it is placed, and
nothing in the switch waits for the time base's position to become valid again.

A port starts a frame only while one of its five lookup request entries is
free. The entry is taken at the frame's header and freed in the core cycle
after its lookup. When the frame is divided and no other port's lookup is
served first, the lookup is made 34 core cycles after the start word. A frame
whose start word leaves the receive FIFO while the position is invalid also
needs a divider lane, so it starts only while fewer than four such frames
started in the 23 core cycles before. While its frames are divided, a port
therefore takes five frames per 35 core cycles (60.9 ns). This is faster than a
link delivers frames at the smallest gap, one per 16 bytes (12.8 ns) with runts
and frames that end within their FCS included, and faster than the host input
delivers 60-byte frames at one beat per core cycle.

Stopped and unsynchronized operation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While the schedule is stopped no entry is handled, frames stay in their slots,
no frame is dropped for its gap, and lower classes run at line rate. The
scrubber keeps running and uses the bank selected by ``ACTIVE_BANK``, so frames
of a stream deleted while stopped are discarded.

When the schedule starts, every dispatcher seeks from entry 0 of the current
cycle as after a step. The RC and BE frames committed before the start were not
guarded, so this seek also passes over every entry whose entry time is less than
the activation margin (12,288 ns) after the start instant t_s, and it ends at
the first entry whose entry time is t_s + 12,288 ns or later. The instant t_s
is the synchronized time at which the dispatcher sees the start, two core cycles
after the core cycle in which the ``CONTROL`` write is performed and within 4 ns
of it. If the cycle position is not valid at the start, or becomes invalid
before this seek has ended, t_s is the time at which the position becomes valid
again.

The entries passed over are neither sent nor counted. Their frames stay in the
slots, and the next handled entry of the stream serves them under the slot
service rules, which discard a frame of an earlier target cycle as ``TT_LATE``.
From t_s until the seek ends, at most 2.5 us later, no lower-class frame is
committed on the port, and after it the guard runs against the first entry to
be handled. The margin is longer than the wire time of the longest lower-class
frame plus the egress backlog and the fetch latency, so every frame committed
before the start has left the wire by then. An entry due 12,292 ns or more
after the write that starts the schedule is therefore handled as usual, and the
frame that it sends starts within 6.4 ns of its entry time and is not counted as
``LATE_LAUNCH``, whatever lower-class load the port carried before the start.

While the time base is not synchronized, admission drops every TT frame as
``TT_UNSYNC``. The dispatcher keeps handling entries on the free-running time
base, so frames already in their slots are sent at their entries, and entries
whose slots are empty count ``TT_EMPTY``.

Counters
~~~~~~~~

The outcomes above are counted under the egress counter kinds listed under
Queues and egress: ``TT_LATE``, ``SCRUBBED`` and ``GAP_DROP`` with the
discarded frame's stored length as bytes, and ``TT_EMPTY`` once per entry with
zero bytes.

Table access
~~~~~~~~~~~~

The reconfiguration controller reads and writes the tables on behalf of the
host and the validator, one entry per request. The dispatcher's own reads take
priority, and a read request waits in the cycles in which the dispatcher reads.
A write takes effect for every read that follows it. The dispatcher reads an
entry when it becomes the next one to handle, and reads it again from the other
bank if a commit passes its commit point in the meantime, so every write made
while the schedule is stopped, or to the shadow bank before its validation, is
seen by the entries handled after it.

Reconfiguration
---------------

The schedule is held in two banks. A bank contains the eight dispatch tables
and their lengths, the stream table bank and the per-port BE rate limits.
Admission and the dispatchers use the active bank, and the host prepares the
other one, the shadow bank. A hardware validator checks the shadow bank, and a
commit then makes it the active bank at the start of a named cluster cycle on
every port at once. Frames keep the epoch with which they were admitted.

Epoch state
~~~~~~~~~~~

The reconfiguration controller keeps the epoch state below and passes it to
every ingress port, the admission pipeline and every dispatcher through
registers of equal depth, so every consumer sees each change in the same core
cycle.

.. list-table:: Epoch state
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``running``
     - The schedule is started (``CONTROL.SCHEDULE_STARTED``).
   * - ``active``
     - The active bank.
   * - ``since``
     - First cluster cycle of the active bank.
   * - ``since_held``
     - ``since`` holds the boundary cycle of the last activation.
   * - ``pending``
     - A commit has passed its commit point and not yet activated.
   * - ``pending_cycle``
     - The boundary cycle of that commit.

The bank of cluster cycle c is:

1. ``active`` while the schedule is stopped;
2. the shadow bank when ``pending`` is set and c is not before
   ``pending_cycle``;
3. the shadow bank when ``since_held`` is set and c is before ``since``;
4. ``active`` otherwise.

Cycle numbers are compared as signed 32-bit differences. The activation
changes the fields so that the bank of every cycle stays the same, and only
the commit point changes it, for the cycles from the boundary on. The
controller holds ``since`` at the boundary cycle for 9,421 core cycles
(16,384 ns) after an activation, with ``since_held`` set, and otherwise keeps
it 2^30 cycles behind the current cycle number with ``since_held`` clear.

A frame's epoch selects the stream record used by the lookup and by admission
and the BE rate bucket, and it is stored with the frame. It is the bank of the
cluster cycle of the frame's arrival time (its admission cycle). The ingress
port converts the frame's start stamp at most 0.5 us after the arrival, and
about 45 ns after it when the frames ahead of it on the link are of 64 bytes and
more, through any sequence of steps, sets and length changes. The port places
the frame at most 24 core cycles after the conversion (see Steps, sets and
cycle length changes) and decides the epoch from the epoch state of the core
cycle in which the frame is placed. A frame can therefore
take a different bank from the one its cycle had at its arrival only if the
retire interval ends, a pending commit is aborted or the schedule is stopped
between its arrival and its placement. The state keeps the bank of every cycle unchanged from the
commit point to 16,384 ns after the activation, so a frame that arrives in
cycle P - 1 and reaches the ingress port after the boundary still takes the old
bank, and a frame that arrives in cycle P takes the new one. A host frame takes
the time of its first beat as its arrival time, that is the time of the core
clock edge that samples the first beat (the edge that ends the cycle in which
``tvalid`` and ``tready`` are both high). A dispatcher uses the bank of the
cycle of the entry that it handles.

Starting and stopping
~~~~~~~~~~~~~~~~~~~~~

While the schedule is stopped both banks can be written, and
``CONTROL.ACTIVE_BANK`` selects the active bank, which is how the first
schedule is loaded. Setting ``SCHEDULE_STARTED`` starts the schedule on the
bank written to ``ACTIVE_BANK`` in the same write, and it is allowed only when
that bank is validated. Otherwise the start is refused, ``SCHEDULE_STARTED``
and ``ACTIVE_BANK`` keep their values, ``SCHED_RESULT`` reads ``NOT_VALIDATED``
and ``IRQ_STATUS.COMMIT_REFUSED`` is set. A start clears the validated state of
the shadow bank, because the shadow bank must then be checked against the
active one. Once started, the active bank changes only by commit. A write of
``SCHEDULE_STARTED`` = 1 while the schedule runs changes nothing, whatever its
``ACTIVE_BANK``.

Clearing ``SCHEDULE_STARTED`` stops the schedule at once. It ends an armed or
pending commit with ``ABORTED``, releases the write locks of both banks and
takes the written ``ACTIVE_BANK``.

Write locks and validated state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A bank is writable while the schedule is stopped. While the schedule runs,
only the shadow bank is writable, and only while no commit is armed or pending
and no retire interval runs. The retire interval is 9,421 core cycles
(16,384 ns) from an activation, during which the retired bank is still read
for frames that arrived before the boundary. Writes of a bank that is not
writable are refused as specified for each register (stream writes complete as
``LOCKED``, ``BE_RATE``, ``BE_BURST``, ``TABLE_LENGTH`` and entry writes
complete with SLVERR) and set ``IRQ_STATUS.WRITE_REFUSED``.

An accepted write is in progress until it has reached its bank. Two kinds of
write can be in progress, in the core cycles given under Cycle timing:

- a ``STREAM_WRITE`` table command, until it completes and ``TBL_STATUS.BUSY``
  falls. The stream table has a write port of its own, so lookups never hold
  it back;
- a dispatch entry write, until its table takes it and ``ENTRY_STATUS.BUSY``
  falls. The dispatcher never holds a write back, but a validation does.

``BE_RATE``, ``BE_BURST`` and ``TABLE_LENGTH`` take effect in the cycle in which
they are performed and are never in progress. While a ``STREAM_WRITE`` to
either bank is in progress, ``VALIDATE`` completes with SLVERR and changes
nothing, as it does while an entry command is busy, so no validation can
complete ahead of a write that started before it. A ``COMMIT`` taken while a
write of the shadow bank is in progress is refused as ``WRITE_PENDING``. With
the write lock, no write of the shadow bank is therefore in progress or
performed while a commit is armed or pending.

Each bank has a validated state, set when a validation of that bank completes
with ``OK``. It is cleared by:

- every accepted write to the bank: a stream record, ``BE_RATE``,
  ``BE_BURST``, ``TABLE_LENGTH`` or a dispatch entry, even with the value
  already held (a stream record write clears it when the command starts and
  again when it completes);
- the start of a validation of the bank;
- a change of the cluster cycle length (both banks). Such a change also
  makes the cycle position invalid, which refuses an armed commit as
  ``STEPPED``, and it must not be made while a commit is pending;
- the start of the schedule (shadow bank);
- an activation (the retired bank, which becomes the shadow bank).

Validation
~~~~~~~~~~

The ``VALIDATE`` command checks one bank: the shadow bank while the schedule
runs, and the bank named in the command while it is stopped. The cross-bank
checks (``BOUNDARY`` and ``TRANSITION``) are made only while the schedule
runs, against the active bank. The validator reads one dispatch entry and one
stream record per core cycle at most, through the same table access as the
host, and keeps a bit per stream and MAC port to find streams with no entry or
with two.

A validation sweeps the tables in segments, one per MAC port while the
schedule is stopped and two per port while it runs (the port's table in the
active bank, then in the validated bank), and then reads the record of every
stream. Below, G is the number of segments (8 or 16), E_v and E_a are the
entries of the validated and of the active bank over all ports, and S is the
number of streams (4,096). A segment takes 4 core cycles besides its entries.
An entry of the validated bank holds its port's table access for 2 cycles,
one read and the write-back of its ``next_cycle`` bit, and an entry of the
active bank for one read. Every entry and every stream also takes one stream
record read. The validator shares these reads with the scrubber, which gets
at most every second read that both request, and it gets no read in a cycle
in which a lookup or a table command reads the same bank. An entry read waits
while the table walker of the port reads its table.

With no traffic, table commands or walker reads, and with the scrubber taking
one stream record read in four cycles, as it does for streams that are not TT,
a validation takes

    4 G + 2 E_v + 4/3 (E_a + S)

core cycles, plus up to 12 for every segment that holds entries and a few for
the start and the end of the sweep. With empty tables and the schedule running
this comes to about 5,530 core cycles. Table walker reads of the port being
swept, lookups and table commands each delay the validation by the reads
they take from it, so software polls ``VALIDATING`` or waits for
``IRQ_STATUS.VALIDATE_DONE`` before it relies on the result.

The quantities below are used, all in ns. L is the cluster cycle length.

.. list-table:: Validator terms
   :header-rows: 1
   :widths: 14 86

   * - Term
     - Value
   * - F(s)
     - Frame time of stream s: 0.8 ns per byte of ``max_len`` + 8
       (``max_len`` counts the FCS, 8 is preamble and SFD), rounded up to a
       whole ns, ceil((``max_len`` + 8) x 4 / 5).
   * - S(s)
     - Spacing after an entry of stream s, F(s) + 12 (the largest interframe
       gap of 15 bytes).
   * - I(s)
     - Interval of stream s, from ``window_open`` to
       E = ``window_close`` + F(s) + 512 + 256 (admission latency and dispatch
       lead), taken around the cycle: when E is L or more, the interval is
       ``window_open`` to L - 1 together with 0 to E - L. Both ends belong
       to the interval.

The shadow bank's tables are swept in port order, 0 to ``MAC_PORTS`` - 1, each
from entry 0 to its length minus one, and then every stream of the shadow
stream table is swept from 0 to ``STREAMS`` - 1. The stream record of an entry
is read from the bank being validated. Each entry is checked in the order of
the table below, and the first failing check of the sweep is reported with its
code, the port and the entry index (the stream number in the stream sweep).
The sweep always runs to its end.

.. list-table:: Validation result codes
   :header-rows: 1
   :widths: 8 18 74

   * - Code
     - Name
     - Failing condition
   * - 0
     - ``OK``
     - Every check passed.
   * - 1
     - ``OFFSET``
     - The entry's offset is not below L.
   * - 2
     - ``ORDER``
     - The offset is not above the previous entry's offset.
   * - 3
     - ``SPACING``
     - The offset is below the previous entry's offset plus S of the previous
       entry's stream.
   * - 4
     - ``BOUNDARY``
     - Entry 0, while the schedule runs and the port's active table is not
       empty: the entry's offset + L is below the offset of the active table's
       last entry plus S of its stream (record from the active bank).
   * - 5
     - ``STREAM_INVALID``
     - The stream is not valid.
   * - 6
     - ``NOT_TT``
     - The stream's class is not TT.
   * - 7
     - ``NOT_ROUTED``
     - The port is not in the stream's port mask.
   * - 8
     - ``WINDOW``
     - ``window_open`` is above ``window_close``, or ``window_close`` is not
       below L.
   * - 9
     - ``DUPLICATE``
     - An earlier entry of the same table names the same stream.
   * - 10
     - ``INTERVAL``
     - The offset lies in I(s).
   * - 11
     - ``WRAP``
     - After the last entry of a table of length 1 or more, reported with the
       last entry's index: the first entry's offset + L is below the last
       entry's offset plus S of its stream.
   * - 12
     - ``HOST_ROUTED``
     - Stream sweep: a valid TT stream has the host port in its mask. Port 8.
   * - 13
     - ``MISSING``
     - Stream sweep: a valid TT stream has no entry on a MAC port in its
       mask. The lowest such port is reported.
   * - 14
     - ``TRANSITION``
     - Stream sweep, while the schedule runs, for a stream valid and TT in
       both banks: on some MAC port the active table has an entry of the
       stream with ``next_cycle`` 1, and the shadow table has no entry of the
       stream with ``next_cycle`` 1. The lowest such port is reported.
   * - 15
     - ``INTERRUPTED``
     - The bank was written, or the schedule was started or stopped, while
       the validation ran. This code replaces any other.

In the stream sweep each valid TT stream is checked for ``HOST_ROUTED``,
``WINDOW`` (reported with port 0), ``MISSING`` and ``TRANSITION`` in this
order.

The validator writes ``next_cycle`` of every swept shadow entry, as 1 when the
entry's offset is below its stream's ``window_open`` and 0 otherwise. A frame
admitted in cycle c is then sent in cycle c by an entry that follows its
interval and in cycle c + 1 by an entry that precedes it. The ``TRANSITION``
check keeps the last frame of the old epoch from sharing the activation
cycle's entry with the first frame of the new epoch: when the old entry sends
the frames of the previous cycle, the frame admitted just before the boundary
is sent in the first new cycle, so the new entry must also serve the previous
cycle.

The validator also records every swept table's largest usable gap in
``LARGEST_GAP``, the largest of offset(i + 1) - offset(i) - S(i) over
consecutive entries and of offset(0) + L - offset(last) - S(last) for the wrap,
with S of each entry's stream, and 0 where this is negative. A table of length
0 records all ones (no limit). The dispatcher drops lower-class frames that
cannot fit in the active bank's value.

Commit and activation
~~~~~~~~~~~~~~~~~~~~~

A ``COMMIT`` command names the boundary cycle P in ``COMMIT_CYCLE``. Its
commit point is 12,288 ns (the activation margin) before the start of cycle P.
The margin is longer than the wire time of the longest lower-class frame plus
the egress backlog, the fetch latency and the dispatch lead, so every RC or BE
frame committed under the old bank's guard has left the wire before the first
entry of the new bank can be due.
The command is evaluated with the time base of the core cycle in which the
schedule block takes it (see Cycle timing), and it is refused, without any
other effect, by the first condition that holds in this order:

.. list-table:: Commit refusals
   :header-rows: 1
   :widths: 8 20 72

   * - Code
     - Name
     - Condition
   * - 8
     - ``NOT_STARTED``
     - The schedule is stopped.
   * - 9
     - ``BUSY``
     - A commit is already armed or pending. That commit is not changed.
   * - 6
     - ``WRITE_PENDING``
     - A write of the shadow bank (a ``STREAM_WRITE`` or an entry write) is
       in progress in the core cycle in which the ``COMMIT`` is taken.
   * - 10
     - ``NOT_VALIDATED``
     - The shadow bank is not validated.
   * - 11
     - ``SHORT_CYCLE``
     - The cluster cycle length is below 12,352 ns.
   * - 12
     - ``STEPPED``
     - The cycle position of the time base is not valid.
   * - 13
     - ``UNSYNC``
     - The time base is not synchronized.
   * - 14
     - ``LATE``
     - The commit point is less than 64 ns ahead: P - N is 0 or less, or it
       is 1 and x is L - 12,352 or more, where N is the current cycle number
       and x the ns within it.

Otherwise the commit is armed and the shadow bank is write-locked. An armed
commit ends, in the first core cycle in which one of these holds, checked in
this order:

1. an ``ABORT`` command or a stop of the schedule: ``ABORTED``;
2. the time base is stepped or set, or its cycle position becomes invalid:
   refused as ``STEPPED``;
3. the time base loses synchronization: refused as ``SYNC_LOST`` (code 15);
4. the controller takes the commit point: the commit becomes pending.

The controller takes the commit point three core cycles after synchronized
time reaches it, as given under Cycle timing. Once pending, the commit can no
longer be aborted or refused. The controller sets ``pending`` with
``pending_cycle`` P. It holds every step or
setting of the time base from 64 ns before the commit point, and the time base
applies a held step or setting in the cycle after the hold is released. A
step that takes effect before the hold refuses the commit, so no step falls
between the commit point and the activation. A commit that is refused or
aborted while the hold is up releases it.

When the cycle number reaches P (P - N is 0 or less), the controller flips
``active``, sets ``since`` to P and clears ``pending``, all in one register,
and releases the hold one core cycle later. It then
reports ``ACTIVATED``, sets ``IRQ_STATUS.COMMIT_ACTIVATED``, records P in
``ACTIVATED_CYCLE`` and starts the retire interval.

The first entry of the new bank can be due at the boundary itself. Apart from
the checks of its own stream, the validator allows the shadow table's first
offset down to the active table's last offset plus S of its stream, less L
(``BOUNDARY``), and down to 0 when this is negative. An entry at offset 0 of
the new table is due 12,288 ns after the commit point. A lower-class frame of
9,216 bytes (W = 7,383 ns) committed under the old bank's guard just before the
commit point has left the wire by then, and the frame sent by that entry starts
within 6.4 ns of the boundary and is not counted as ``LATE_LAUNCH``.

Every refusal of a start or a commit, immediate or later, sets
``IRQ_STATUS.COMMIT_REFUSED``. An abort sets no interrupt bit.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table:: Simultaneous requests
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - ``ABORT`` around the commit point
     - An ``ABORT`` taken while the commit is still armed wins, also after
       synchronized time has reached the commit point. It completes with OKAY,
       ``SCHED_RESULT`` reads ``ABORTED``, no interrupt bit is set and the
       step hold is released. Once the commit is pending, ``ABORT`` completes
       with SLVERR and leaves it to activate. ``ABORT`` while no commit is
       armed always completes with SLVERR. The write response tells the two
       outcomes apart. The last winning cycle is given under Cycle timing.
   * - A bank write and a validation of that bank
     - A write performed while ``VALIDATING`` reads 1 makes the validation
       complete as ``INTERRUPTED``. A write performed in the cycle in which
       the validation completes leaves its result but clears the validated
       state that the result would set.
   * - A bank write and a ``COMMIT``
     - Writes of the shadow bank are refused from the cycle after the
       ``COMMIT`` is taken until the commit ends. A write performed
       before it clears the validated state in time for the commit's check.
   * - A write of the shadow bank in progress at a ``COMMIT``
     - The commit is refused as ``WRITE_PENDING``, also when the write
       completes while the command is evaluated.
   * - A ``STREAM_WRITE`` in progress and ``VALIDATE``
     - ``VALIDATE`` completes with SLVERR, whichever bank either names.
   * - A ``BE_RATE`` or ``BE_BURST`` write and the completion of a stream
       record write in the same cycle
     - Both count as writes to their banks.
   * - Host entry access and a validation
     - An entry command issued while a validation runs waits for its end,
       and an entry write makes the validation complete as ``INTERRUPTED``.
       ``VALIDATE`` completes with SLVERR and changes nothing while an entry
       command of either kind is busy.
   * - A frame that arrives before a boundary and reaches the ingress port
       after it
     - It takes the bank of its arrival cycle (see Epoch state).
   * - Entry access and the dispatcher
     - The dispatcher's reads take priority. A write is seen by every read
       that follows it.

Cycle timing
~~~~~~~~~~~~

The controller reads the time base through two register stages and decides in
the third cycle, so it takes the commit point three core cycles after
synchronized time reaches it. The stages keep the cycle number difference and
the comparison with the commit point off the time base's output paths at
575 MHz. The timing below is given in core cycles from these reference cycles:

- k, the first core cycle in which synchronized time, in whole ns as the time
  base holds it, is at or past the commit point P x L - 12,288 ns;
- b, the first core cycle in which it is at or past the boundary P x L;
- s, the core cycle in which a write is performed, as defined under Bus
  behaviour. It is the cycle before ``BVALID`` is asserted for the write.

The schedule registers are served by their own block, which takes a write two
core cycles before it is performed. A ``COMMIT`` is taken five core cycles
before it is performed, or four when it is refused as ``NOT_STARTED`` or
``BUSY``, because its write response waits for the verdict. Every effect of a
write to the schedule registers on the controller, such as a command, a check,
a write lock or a clear of the validated state, is dated by the cycle in which
the block takes the write. A read of a schedule register returns the state of
the cycle two core cycles before the read is performed.

Finding the commit point
^^^^^^^^^^^^^^^^^^^^^^^^

A read of ``TIME_NS_LO`` performed in cycle r returns the time that the time
base holds in cycle r, and latches the fraction of the same cycle into
``TIME_FRAC``. While the increment does not change, the time held in cycle
r + n is that time plus n times the increment, in 32.32 ns, and k is the first
cycle in which its whole ns reach the commit point. A write of ``TIME_SET_HI``
performed in cycle w makes the time base hold the set time, with a zero
fraction, in cycle w + 8, the cycle of the ``stepped`` pulse, and the
increment is added from cycle w + 9 on. Such a prediction is exact while
``SYNC_ENABLE`` is 0, because the servo changes the increment while
synchronization runs.

Commit point and activation
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The commit is armed up to cycle k + 2 and pending from cycle k + 3. An
``ABORT`` is decided by the state of the cycle in which the block takes it, so
one performed in k + 4 or earlier wins. ``VALIDATE`` and the writes of the
shadow bank are refused in every cycle from the ``COMMIT`` to the end of the
retire interval, because the shadow bank is write-locked, and their outcome
does not depend on the offset from k.

.. list-table:: Outcomes around the commit point
   :header-rows: 1
   :widths: 16 21 13 25 25

   * - Performed in
     - ``ABORT``
     - ``VALIDATE``
     - ``STREAM_WRITE`` of the shadow bank
     - Entry write of the shadow bank
   * - k + 4 or earlier
     - OKAY, ``SCHED_RESULT`` reads ``ABORTED``
     - SLVERR
     - OKAY, completes as ``LOCKED``
     - SLVERR
   * - k + 5 or later
     - SLVERR, the commit activates
     - SLVERR
     - OKAY, completes as ``LOCKED``
     - SLVERR

The consumers of the epoch state see ``pending`` from cycle k + 5. The step
hold is raised with the same delay as the commit point, in cycle h + 3, where h
is the first cycle in which synchronized time is at or past 64 ns before the
commit point. A ``TIME_SET_HI`` write performed in h + 1 or earlier takes
effect and refuses the commit as ``STEPPED``, and one performed in h + 2 or
later is held.

The controller flips ``active`` in cycle b + 3 and the consumers see the flip
in b + 5. The hold is released in b + 4, so the time base holds a held set
time in b + 11. The retire interval ends with cycle b + 9,423, and the retired
bank is writable again from cycle b + 9,424. A ``STREAM_WRITE`` performed in
that cycle or later is accepted, and so is a write to the schedule registers
performed in b + 9,426 or later.

Write windows
^^^^^^^^^^^^^

.. list-table:: Writes in progress
   :header-rows: 1
   :widths: 28 36 36

   * - Write performed in cycle s
     - In progress
     - ``BUSY``
   * - ``STREAM_WRITE``
     - Cycles s + 1 to s + 3. The record reaches its bank and the write
       completes in s + 3.
     - ``TBL_STATUS.BUSY`` reads 1 in reads performed in s + 1 to s + 3 and
       0 from s + 4.
   * - Entry write, no validation running
     - Cycle s - 1 only.
     - ``ENTRY_STATUS.BUSY`` never reads 1, because the block serves the
       next access only after the write.
   * - Entry write while a validation runs
     - From cycle s - 1 until the first cycle in which the validation no
       longer runs.
     - ``ENTRY_STATUS.BUSY`` falls one cycle after ``VALIDATING``.

The bus performs one write at a time, so the earliest ``COMMIT`` after a
``STREAM_WRITE`` is one whose address and data are presented by the cycle in
which ``BVALID`` of the ``STREAM_WRITE`` is asserted, with ``BREADY`` high. It
is taken in s + 3 and performed in s + 8, and it is refused as
``WRITE_PENDING``. A ``COMMIT`` performed in s + 9 or later is not refused as
``WRITE_PENDING``. It is refused as ``NOT_VALIDATED`` instead, because the
write cleared the validated state of the shadow bank. In the same way the
earliest ``VALIDATE``, performed in s + 5, completes with SLVERR, and one
performed in s + 6 or later is accepted.

An entry write with no validation running has completed before the block takes
any later access, so no ``COMMIT`` is refused as ``WRITE_PENDING`` because of
it. While a validation runs, the entry write waits for the end of the
validation, which it interrupts, so the validation time bounds its window.

Test plan
=========

Verification runs at three levels. A transaction-level reference model,
written from the interface specification, predicts every egress frame and
every counter of the top-level tests. The hardest units have testbenches of
their own. SymbiYosys proves by k-induction the guard arithmetic, the epoch
state of the reconfiguration controller, the cuckoo move rule, the outcome of
a frame in its slot and the guard time of every lower-class commit on one
dispatcher. It checks the buffer's cell conservation and the resolution of an
entry after the lower-class frames ahead of it to a bounded depth. Each
proof also checks the assertions of the RTL that it reads. The proofs run at
small sizes, and their properties also run as assertions in simulation. All
simulations run with Verilator, assertions on, from a random initial state
and fixed seeds.

Top-level tests
---------------

Each test is run by ``make test-<name>`` and by ``make test``. A test passes
when every egress frame and every counter matches the model and no assertion
fires. Tests that are known to fail are listed in ``dv/known_failures.txt``
with a reason. They still run, and they are reported, but they do not fail
the run.

In every test the transmit monitor of each port checks the coding and the
deficit idle count. Every start character must be on lane 0 or lane 4.
Between frames only idle, start and error characters may appear. A start is
followed by six 0x55 bytes and the SFD unless an error character cuts it
short, and a frame must end with a terminate or error character. A gap is
counted from the terminate character, or from the character after an error
character, to the next start character. Every gap must be at least 9 bytes,
and over any run of consecutive gaps the sum of 12 less each gap must not
exceed 3. Each error names the port, the byte position on its XGMII and the
rule.

Every test also checks that every lane of every port carries idle while the
transmit reset of power-up is held, from the first sample of the monitor up
to the word launched at the third rising edge after the release. The
transmit reset tests make the same check from 1 ps after each assertion. A
frame cut by a transmit reset ends in idle, which the monitor counts as a
coding error, so these tests clear the monitor's coding errors after the
reset.

The monitor cannot tell a transmitter that waits for a frame from one that
has a frame ready, so the 15-byte maximum and the 12-byte mean are checked
only in backlog windows, which a test declares on a port where its traffic
keeps a frame ready. Inside a window every such gap must be 9 to 15 bytes,
and over any run of them the sum of each gap less 12 must not exceed 3. A
port with windows fails when no gap was checked in them.

``LATE_LAUNCH`` must stay zero, and
every TT frame must start within 6.4 ns of its entry, in every test except
``sync_late_launch``, which sets the time while a BE frame committed before
the set is on the wire.

No frame may be refused by buffer admission, except in the tests that
overload a share on purpose (``buffer_exhaustion``, ``tt_accuracy``,
``servo_step_schedule``, ``reconfig_target``, ``reconfig_corners``,
``reconfig_jumbo_commit``, ``schedule_start``, ``sync_reconfig``,
``step_guard`` and ``tt_multicast_slot``). There
the model judges every frame that reaches buffer admission. The cycles of the
decision and of the release are not visible at the XGMII, so the model keeps
two bounds of the cells charged to each ingress port and class and to the
shared pool. The high bound charges each cell from the arrival of its first
byte and holds a frame's cells until 200 ns after the last of its copies has
left the XGMII. The low bound charges each cell of an admitted frame 512 ns
after its last byte, the admission bound, and holds the cells until 400 ns
before the start of the frame's last copy, the earliest time its egress port
can have taken it. A copy that never leaves holds its frame's cells to the
end of the run at the high bound and not at all at the low bound. Frames of
one ingress port are stored in arrival order, so its earlier frames count as
charged before the judged one. A frame must be accepted when every cell of it
is granted at the high bound, and must be refused when one of its cells is
refused at the low bound. A frame between the two may go either way. Each of
these tests prints the frames judged in each of the three verdicts and how
many of those in between were refused.

Most tests end with the counter check. It reads every ingress and egress row
and the row of every stream that the model counted or the test names, and
compares frames, bytes and dropped frames with the model. Dropped frames
must read zero on ingress and egress rows. ``LOST_CELLS`` must equal the
model's lost cells, and ``FREE_CELLS`` must come back to 8,192 less them
within 2,000 reads, because sync masters may still be sending. The four
words of the ECC log of every RAM without an injected error must read zero,
and so must the synchronization counters when ``SYNC_ENABLE`` has never been
written as 1. Once it has been, the synchronization counters must equal the
counts of the synchronization model. Every test that enables
synchronization follows the close points as given under Integration cycles,
from every enable, clear and set that it makes and from the step of every
close that it judges. The mark may lie below D and a step may have any size.
The close point and number of every judged close, the ``SYNC_COLLECTION``
expected after it and the first close after the last judged one come from
these close points alone, and never from a time read after a close. Every
close that the test does not judge with the synchronization model is empty
and counts in ``SYNC_CLOSES`` and ``SYNC_SHORT`` alone, so in the tests with
their own masters every close after the masters have stopped counts that way
until ``SYNC_ENABLE`` is cleared. An enable, clear, step, set or mark within
500 ns of a close point is an error of the test, and so is a
``SYNC_COLLECTION`` read within 500 ns of the next close point. The TT,
reconfiguration, schedule, timing and edge tests run the check beside their
own checks.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it covers
   * - ``forwarding``
     - Unicast and multicast up to nine destinations, untagged, priority
       tagged, one and two tags with 0x8100 and 0x88A8 outer TPIDs, misses,
       FCS, runt, oversize and code errors, PCP rewrite, host input and output
       with back-pressure. Frames built by scapy and decoded by tshark.
   * - ``registers``
     - Register reset values, AXI4-Lite write orders, SLVERR, table commands,
       both stream-table banks, a start on a validated bank and the lock of
       the active bank, time set and read. ``FREE_CELLS_MIN`` at reset, after
       one 9,212-byte frame alone (144 cells below 8,192), after a clear while
       idle, with ten frames held by the stalled host output, after a clear
       while they are held and after the host output has taken them.
   * - ``throughput_random``, ``throughput_mix``
     - Full load on all eight ports in port permutations, random 64 to
       1,518-byte frames and a 64 and 9,216-byte mix, receive clocks up to
       100 ppm slower than transmit. No frame may be lost, and the frames
       offered less those lost must equal the frames in the captures. The
       peak occupancy reported is 8,192 less ``FREE_CELLS_MIN``, cleared
       before the load. Under random load the model cannot predict the lowest
       free count, so the mark is checked only against what the model bounds.
       It must not exceed any ``FREE_CELLS`` value read about every 100 ns
       during the load, and the peak must be at least the cells of the
       largest forwarded frame. Each egress has one source, so it is behind
       by the longest frame it has received. A backlog window on every egress
       and permutation checks the gaps ahead of frames of under 400 stored
       bytes that follow a frame of at least 1,400 stored bytes (random), and
       ahead of the 64-byte frames that follow the first 9,216-byte frame
       (mix).
   * - ``throughput_random_long``, ``throughput_mix_long``
     - The same load for at least 1 ms per port and permutation (about
       86,000 random frames and 13,000 frames of the mix). Offered and
       forwarded frames, the rate offered and the rate sent per port, and
       the peak buffer occupancy from ``FREE_CELLS_MIN``, checked as in the
       shorter runs, with the same backlog windows. They take far longer
       than the other tests and run by ``make test-long``, not by
       ``make test``.
   * - ``line_rate_64``, ``line_rate_69``
     - Line rate on all eight ports with 64-byte frames (119 Mframes/s) and
       with 69-byte frames, the worst beat and cell overhead. Every egress
       has one source of frames of one length at a receive rate no higher
       than its own, so a frame is ready only about when the gap ahead of
       it ends. These tests declare no backlog window.
   * - ``multicast_all``
     - Sustained multicast to all nine destinations, free cells restored.
   * - ``host_min_size``
     - Minimum-size host frames at full AXI4-Stream rate with 64-byte frames
       on all ports, every counter checked.
   * - ``buffer_exhaustion``
     - Seven ports into one, drops counted as ``BUFFER``, then full-rate
       forwarding on every port with no loss. A reservation of 7,000 cells
       for the host port's TT class leaves a shared pool of 872 cells, which
       the seven sources share.
   * - ``class_order``
     - Strict priority of RC and BE classes and the deficit round robin
       shares of BE1 and BE0. A visit is held to within one frame of the
       quantum only while its queue is surely backlogged, because a queue
       that may have become empty has lost its deficit and starts its count
       again.
   * - ``reset_core``, ``reset_tx``, ``reset_rx``
     - Each clock domain's reset alone in mid-traffic, frames before and
       after checked. After the core reset a transfer is made in the first
       cycle after the reset ends. After a receive reset the next frame is
       queued as the reset is released, behind what is left of the cut
       frame, so it starts about 92 receive cycles later
       (``reset_first_access`` places frames at the first receive edges
       after the release, and ``reset_tx_first_cycle`` makes the first
       transfer after the transmit reset).
   * - ``ecc_multicast``
     - Single and double-bit errors injected into buffer data of a multicast
       frame, error characters on every copy, logs, counters and free cells.
   * - ``ecc_link_b_multicast``
     - A single-bit error injected into the next write of cell link copy B,
       then six multicast frames of 200 to 1,000 bytes from port 0 to ports
       1 to 3 and the host. Every egress port is idle, so the copies start
       together and their walks read the failing link within a few cycles.
       About 560 KB of unicast frames on every port follow, enough to pass
       every cell through the free lists. The corrected link is written back
       to both copies before the read that found it is answered, so the log
       of copy B must count exactly one corrected error, with ``ECC_FIRST``
       and ``ECC_LAST`` the same valid corrected entry of a cell. The other
       three logs must be empty, ``IRQ_STATUS`` must read ``ECC_CORR`` of
       copy B and ``INJECT_DONE`` alone, and every copy must leave whole. The
       round is repeated with copy A, and with copy B and frames to all eight
       MAC ports and the host. Every counter against the model.
   * - ``queue_ecc``
     - A single-bit error in a queue link, then double-bit errors in the
       queue of one port fed by four, repeated until the cells discarded from
       ingress port 0 exceed its BE0 share, set to 64 cells. After each
       discard ``LOST_CELLS``, ``FREE_CELLS``, the queue link log and the
       interrupt bits. Port 0 then still forwards BE0. The recovery stops the
       sources, waits until every stored frame has left, which stands in for
       the specified cluster cycle and 1 ms, and resets the core, after which
       ``LOST_CELLS`` reads 0 and ``FREE_CELLS`` 8,192.
   * - ``queue_ecc_multicast``
     - Multicast BE0 frames from port 4 to ports 3, 5 and 7 queued behind a
       double-bit queue link error in the BE0 queue of port 7, then of port 5
       and then of port 3, the lowest-numbered destination, each time behind
       a unicast backlog from ports 0 to 2. The discarded copies must be one
       run of the target's queue, and the other two copies of each frame must
       be sent. After each round, once the traffic has stopped,
       ``LOST_CELLS``, ``FREE_CELLS``, every counter (``QUEUE_DISCARD`` of the
       target among them), the queue link log and the interrupt bits are
       checked against the model. The BE0 share of ingress port 4 is 64
       cells, fewer than its discarded copies hold, so its later frames are
       forwarded only if every discard returned their charge. Unicast and
       multicast traffic afterwards is checked by the model.
   * - ``queue_ecc_double_fault``
     - The same streams with errors in the BE0 queues of ports 7 and 5 (host
       frames fill port 7 and ports 0 to 2 fill port 5), so that the
       multicast frames lose copies in both queues and are counted by both
       steps. Once the traffic has stopped, ``LOST_CELLS`` must count each
       lost frame once, and the log holds one error of each port. The other
       checks and the later traffic are those of ``queue_ecc_multicast``.
   * - ``table_full``
     - The hash of the specification's test vectors, then insertions until one
       is refused as ``FULL``. The refused key must miss and every inserted
       key, read back one by one, must be found with its stream, and frames
       to inserted keys are forwarded. Every key whose bucket in way 0 is the
       refused key's is then deleted, the refused key must insert with
       ``OK``, and every other key is read back again. Frames to the new key
       are forwarded and frames to the deleted keys count as ``MISS``.
   * - ``stream_update``, ``stream_rewrite``
     - Keys inserted and deleted and stream records rewritten while traffic
       runs.
   * - ``rc_policing``
     - RC spacing around the interval and one stream arriving on four ports
       in the same cycles.
   * - ``be_rate``
     - BE token buckets.
   * - ``be_bucket_rules``
     - The BE buckets of port 2 in both banks, 0.1 byte per core cycle up to
       4,000 bytes, with the schedule stopped. Bank 1 is emptied, left for
       100 us while bank 0 is active and must then refuse a 1,500-byte frame,
       and it forwards one after 30 us of its own refill. A lower burst of
       1,500 bytes cuts the full bucket of bank 0 at once, so the second of
       two 1,000-byte frames is refused. A higher burst, a rate of 0 held for
       50 us and then a rate of one byte per cycle keep the level, and a
       burst of 300 bytes written to bank 1 while bank 0 is active cuts that
       bucket too. Every frame's verdict must be the planned one, with no
       margin left to the model.
   * - ``mac_errors``
     - Each receive error alone on each port.
   * - ``tx_underrun``
     - The buffer reads of one port withheld for 3 us while a 1,500-byte frame
       is on its wire, so its transmit FIFO runs dry. The frame ends with an
       error character and counts as ``UNDERRUN`` and not as ``SENT``, and
       the frames after it leave whole.
   * - ``timestamps``
     - Arrival times against the start-character times with links drifting
       by ppm and the core clock offset.
   * - ``tt_accuracy``
     - Every TT start character against its entry time from the model, within
       6.4 ns, with BE at line rate into all eight ports, the core clock
       100 ppm slow, five entries per port in a 20 us cycle (one before its
       window, one multicast stream on four ports). In each of 75 cycles
       every stream is sent one frame, 34 frames that leave as 40 TT
       transmissions. The schedule starts 500 ns into the first cycle, so
       the first three entries of each port in that cycle are passed over,
       and the frames of the second and third are discarded as ``TT_LATE``.
       Every other transmission is measured, and the results line counts
       the measured frames. The test fails when fewer than 2,000 are
       measured. Worst early and late error per port, guard of every entry,
       BE frames offered, forwarded and refused by buffer admission, with the
       BE copies and TT frames adding up to the captures. The guards and TT
       frames of each port's entries can hold back its BE0 source past the
       shared threshold.
   * - ``tt_guard``
     - RC0, RC1, BE5 and BE0 frames of 64, 1,518 and 9,216 bytes offered at
       sweeping times ahead of entries behind a jumbo backlog, two TT entries
       back to back, a TT stream of sync frames, and 64-byte sync frames of
       every lower class swept across the guard of each entry in 3.1 ns
       steps. No TT start late, no lower-class frame inside an entry's guard,
       sync residence time against the wire.
   * - ``tt_gap_drop``
     - A table of 1,000 entries 1 us apart, 1,518-byte BE heads dropped as
       ``GAP_DROP`` among frames that fit, two other ports at line rate
       without loss, every empty entry counted.
   * - ``tt_late_full_empty``
     - ``TT_LATE``, ``TT_EMPTY``, ``TT_SLOT_FULL``, ``TT_WINDOW`` and
       ``TT_LENGTH``, a multicast stream deleted while stopped with both
       slots full (``SCRUBBED`` within one sweep, free cells back to their
       idle value), a frame left in its slot across a start (late), and
       synchronization turned on without masters while the schedule runs
       (a slotted frame still sent, entries counted, ``TT_UNSYNC``, and
       empty closes in the synchronization counters).
   * - ``tt_window_wrap``
     - Validator results for an entry inside its window, at the end of its
       interval and in a wrapped interval, ``next_cycle`` and
       ``LARGEST_GAP`` read back, and frames of a window that wraps the
       cycle end (a jumbo frame ending in the next cycle) sent in the cycle
       after their arrival.
   * - ``tt_empty_gap``
     - The schedule runs a 6,000 ns cycle with every table empty, so
       ``LARGEST_GAP`` reads all ones and the gap drop uses the cycle length
       less 128 ns. Frames of stored length 7,303 (the longest that fits),
       7,304, 1,514, 9,212 and 60 bytes go to port 5 one at a time and to
       port 6 nearly back to back. The three longer than the limit on each
       port are counted as ``GAP_DROP`` at the head of their queue, and the
       others leave, those on port 6 after the dropped heads ahead of them.
   * - ``tt_window_edges``
     - TT frames of 64 and 1,500 bytes, started on lane 0 and on lane 4,
       whose arrival time falls about 20 ns before and after
       ``window_open`` and ``window_close`` of their stream. The four
       frames inside the window are sent at their entry within 6.4 ns, and
       the four outside are counted as ``TT_WINDOW``, on the ingress rows
       and as dropped frames of their streams. The entry of the last cycle
       finds no frame and counts ``TT_EMPTY`` on ports 1 and 2. A window
       taken from the end of the frame or from the admission decision
       fails.
   * - ``cycle_one_second``
     - A cluster cycle of 10^9 ns. While stopped, the validator is run at
       1 ns either side of the end of a wrapped interval, of
       ``window_open``, of ``SPACING`` and of ``WRAP``, with an offset and
       a ``window_close`` equal to the cycle length, and code, port and
       index are compared with the model. ``LARGEST_GAP`` of a table whose
       wrap gap takes a sum of offset and cycle length above 2^30 must read
       999,898,764. Time is then set 120 us before the end of cycle 4
       (past 2^32 ns) and the schedule started. ``BOUNDARY`` is checked at
       1 ns either side while it runs, and a commit of cycle 5 must activate
       at that boundary. Six TT frames leave within 6.4 ns of entries at
       offsets from 30,000 ns before the cycle end to 493 ns after it, among
       them a ``next_cycle`` entry of the wrapped window and two full-length
       frames back to back across the boundary, one from each bank. Every
       entry handled finds its frame, so ``TT_EMPTY`` stays zero, and the
       rows of streams 705 and 706, which carry no frames, read zero.
   * - ``reconfig_target``
     - Twenty commits among three schedules (maintenance, flight, degraded) in
       a 25 us cycle with BE at line rate into all eight ports. Six TT streams
       are in every schedule, with windows and entries moved across the cycle,
       one stream sent in the cycle after its window throughout and one whose
       port mask changes. Two streams sent in the cycle after their window
       rewrite the outer PCP differently in each schedule, so a frame that
       waits across an activation must leave with the PCP of its own epoch.
       Four more are added and removed, one of them removed while a frame waits
       for the next cycle. Every TT start is checked against the entry of the
       bank of its cycle, every frame of a stream in all schedules must leave
       exactly once, and every counter, ``ACTIVATED_CYCLE`` and
       ``COMMIT_ACTIVATED`` are checked against the model. Reports commits,
       BE frames offered, forwarded and refused by buffer admission, TT
       frames sent, lost, unexpected and away from their entry time. The
       BE copies and TT frames counted must add up to the frames in the
       captures. Every port has entries in some schedule, so the BE0 load of
       every port can pass its shared threshold.
   * - ``reconfig_corners``
     - A 1,500-byte TT frame on the wire across the activation boundary,
       followed by the new bank's first entry at the spacing limit, with the
       same pair inside one table and an entry handled before the start of its
       cycle in both banks for comparison. A stream deleted by the commit while
       two of its frames wait in each of its slots (``SCRUBBED`` within 120 us,
       free cells back to idle). A ``TIME_SET`` requested between the commit
       point and the boundary, which must take effect only after the flip. Loss
       of sync (``CONTROL`` ``SYNC_ENABLE`` set with no master) 500 ns before
       the commit point, refused as ``SYNC_LOST``, and 500 ns after it,
       activated. BE at line rate throughout, every frame and counter against
       the model, with the synchronization counters counting an empty close
       for every close point passed while synchronization is on. Only the
       BE0 load of every port but port 1 can pass its shared threshold. Port 2
       has no entries and receives no TT frames. The guard of its empty table
       before each cycle start holds back less than the 1,500-byte frame of
       726 that port 1 sends in place of BE0 every cycle.
   * - ``sync_reconfig``
     - Four sync masters drifting by up to 100 ppm and one sending arbitrary
       times bring the switch to ``SYNCHRONIZED`` with the core clock 90 ppm
       fast, so the servo changes the rate at every close. Closes fall 20 us
       into each 50 us integration cycle, and ``SYNC_CYCLES`` is 2 to shorten
       the run. A 25 us schedule then runs with BE at line rate, and two
       commits activate 5 us after a close whose rate update falls between
       their commit point and their boundary. One correct master stops before
       a third commit, whose close before the commit point holds four
       readings, and the commit must activate as written. Then every master
       stops with ``LOSS_CYCLES`` at 1, so the close 17.7 us before the commit
       point leaves ``SYNCHRONIZED``, and the armed commit is refused as
       ``SYNC_LOST`` with no flip. A last commit is armed with synchronization
       off, on the validated state that the refusal left. Synchronization is
       switched on after its commit point, and the coldstart close requests a
       step of about 1,000 ns 5 us before the boundary. The step must take
       effect after the flip and count in ``SYNC_STEPS``. Every TT start is
       checked within 6.4 ns of its entry in the time that the servo keeps,
       and every frame of a stream in all schedules must leave exactly once.
       The guard, ``ACTIVATED_CYCLE``, every reading, rate and state and every
       counter are checked against the model. The counter check at the end
       includes the synchronization counters, which must not move after the
       last judged close, because no master sends again and stopping the
       schedule clears ``SYNC_ENABLE`` before the next close point. Every
       port has entries in some schedule, so the BE0 load of every port can
       pass its shared threshold.
   * - ``reconfig_refusals``
     - Every commit refusal (``NOT_STARTED``, ``BUSY``, ``NOT_VALIDATED``,
       ``SHORT_CYCLE`` at 12,351 ns and not at 12,352 ns, ``STEPPED`` at once
       and while armed, ``UNSYNC``, ``LATE`` for the current, a past and the
       next cycle inside the margin, ``SYNC_LOST``), ``ABORT`` while armed,
       while pending and with nothing armed, and a stop while armed. Each
       validator rule failing alone with its port and index, the limits of
       ``SPACING`` and ``INTERVAL`` (also wrapped) on both sides, the first
       of two faults, ``INTERRUPTED``, the ``BOUNDARY`` pair 1 ns short and
       at the limit, and the ``TRANSITION`` case, all against the validator
       model. The validated state cleared by each kind of bank write, a
       cycle length change and a start, the write locks while running,
       armed and retiring, a start on a bank never validated, and the
       ``SCHED_STATUS`` fields throughout. The test ends with the counter
       check, in which every entry handled while the base schedule runs
       counts as ``TT_EMPTY``. Starts and stops are placed between the
       entries, and each time set is held back while an entry is handled
       within 400 ns of it, so the model knows which entries were handled.
       The synchronization counters count an empty close for every close
       point passed in the two spells with synchronization on.
   * - ``reconfig_races``
     - Requests that meet, in a 12,400 ns cycle with a table of 100 entries
       90 ns apart, with every write placed in an exact core cycle. The time
       of each core cycle is worked out from a ``TIME_NS_LO`` and
       ``TIME_FRAC`` read and checked again by later reads. ``VALIDATE`` while
       an entry read is held by the seek after a start (SLVERR,
       ``VALIDATE_RESULT`` unchanged), and ``COMMIT`` while an entry write
       waits for a validation (``WRITE_PENDING``, the validation
       ``INTERRUPTED``). Under 64-byte frames at line rate on all eight ports,
       started in phase so that their lookups come in runs, and one-beat host
       frames, a ``STREAM_WRITE`` to the shadow bank at 8 phases of the frame
       time, followed by a ``COMMIT`` performed 8 and 9 cycles after it
       (``WRITE_PENDING``, then ``NOT_VALIDATED``) or a ``VALIDATE`` performed
       5 and 6 cycles after it (SLVERR with ``VALIDATE_RESULT`` unchanged,
       then a validation that passes). ``TBL_STATUS.BUSY`` is read in the
       last cycle of the write (1) or the first cycle after it (0), and no
       commit arms. For commits of the next boundary, ``ABORT``, ``VALIDATE``,
       a ``STREAM_WRITE`` and an entry write of the shadow bank are each
       performed in cycles k + 2 to k + 7, where k is the first cycle in which
       synchronized time reaches the commit point. ``ABORT`` must win up to
       k + 4 (OKAY, ``ABORTED``, no interrupt bit, the bank unchanged past the
       boundary) and lose from k + 5 (SLVERR, ``PENDING``). The other requests
       are refused in every cycle (SLVERR, or ``LOCKED`` for the stream
       write, with ``WRITE_REFUSED``). Every commit not aborted activates at
       its boundary (``ACTIVATED``, ``ACTIVATED_CYCLE``,
       ``COMMIT_ACTIVATED``). After each activation a ``STREAM_WRITE`` of the
       retired bank is performed in b + 9,423 (``LOCKED``) or b + 9,424
       (accepted), or a ``TABLE_LENGTH`` write in b + 9,425 (SLVERR) or
       b + 9,426 (OKAY), where b is the first cycle at the boundary. Frames
       of a stream routed differently in the two banks, arriving up to 2 us
       before each boundary (also from the host) and after it, must leave by
       the record of their arrival cycle. The test ends with the counter
       check, which also reads the rows of the table's streams and of the
       written stream (zero, they have no key). Buffer admission may refuse
       no frame, because every egress port is fed by one ingress port.
   * - ``cycle_timing``
     - The step hold, the epoch flip, a held time set and the entry write
       window at exact core cycles, in a 12,400 ns cycle with empty tables
       and no traffic. Accesses are placed and timed as in
       ``reconfig_races``, and a read of a schedule register is taken as
       performed in the cycle before ``RVALID``. For commits of the next
       boundary a ``TIME_SET_HI`` write is performed in h to h + 3, where h
       is the first cycle in which synchronized time is at or past 64 ns
       before the commit point. A write in h or h + 1 must refuse the commit
       as ``STEPPED`` and set the time in w + 8. A write in h + 2 or h + 3 is
       held and the commit activates. ``TIME_NS_LO`` read in b + 10 then
       returns the time without the set and read in b + 11 the set time with
       a zero fraction, and a later read dates the set to b + 11.
       ``SCHED_STATUS`` read in b + 4 shows the commit still pending on the
       old bank and read in b + 5 the new active bank, which is the
       controller's flip in b + 3. A ``VALIDATE`` of the shadow bank is
       followed by an entry write that waits for it. The validation takes
       one cycle longer in one phase of the core cycle count modulo 4, so v,
       the first cycle in which it no longer runs, is found from
       ``VALIDATING`` for each phase. ``SCHED_STATUS`` must show
       ``VALIDATING`` and ``ENTRY_BUSY`` in the state of v - 1, only
       ``ENTRY_BUSY`` in v and neither in v + 1, and a ``COMMIT`` taken in v
       is refused as ``WRITE_PENDING`` and one taken in v + 1 as
       ``NOT_VALIDATED``. With no validation running, an ``ENTRY_STATUS``
       read right behind an entry write reads ``BUSY`` as 0, and a
       ``COMMIT`` right behind it is refused as ``NOT_VALIDATED``. The
       consumers' view of the flip in b + 5 is not checked, because the flip
       leaves the bank of every cycle unchanged and is not visible outside
       the switch. The first cycle of the entry write window, s - 1 for a
       write performed in s, is not checked either. The schedule block serves
       one access at a time, and no later access can reach that cycle. At
       the end every counter must read zero, the row of stream 0, which the
       entry writes name, included.
   * - ``reconfig_jumbo_commit``
     - Six activations in a 25 us cycle, each bringing on port 2 or 3 a
       first entry at offset 0 where the old bank's entry was at 3,000 ns.
       Before each commit point a 9,216-byte BE5 frame is put on that port's
       wire from 300 ns to 7,300 ns ahead of it (in steps of 1,400 ns over
       the commits) with two more queued behind it, over BE0 at line rate.
       Every TT start within 6.4 ns of its entry time, the guard of every
       entry, every frame and counter against the model. The BE0 load of
       ports 1 and 2 can pass its shared threshold. The jumbo frames leave by
       strict priority between commits and the TT frames use a few cells.
   * - ``schedule_start``
     - Five starts of the schedule while two ports send 9,216-byte frames
       into port 2. An entry 12,330 ns after each start (just past the
       start margin) must send its frame within 6.4 ns and without
       ``LATE_LAUNCH``. An entry 4,000 ns after the start is passed over,
       neither sent nor counted, and its frame is discarded as ``TT_LATE``
       by the stream's entry in the next cycle. Every frame and counter
       against the model. The 9,216-byte frames of ports 0 and 1 can pass
       their shared threshold.
   * - ``schedule_start_short_cycle``
     - Two starts of the schedule in each of the cluster cycles of 1,200,
       2,500, 5,987 and 7,000 ns, with one TT stream of at most 128 bytes
       from port 5 and one entry at 200 ns on port 3, which serves the
       previous cycle. Two ports send BE frames of up to 1,000 bytes into
       port 3 at about 15% of line rate each, so no frame is dropped for its
       gap. Each start is placed so that the first entry past the activation
       margin lies a quarter or three quarters of a cycle after the margin's
       end, several cycles ahead of the start's own cycle. A frame arrives
       in the window of every cycle from two cycles before that entry's, for
       30 us and at least six entries. The entries within the margin must be
       passed over, the first handled entry must discard the oldest frame as
       ``TT_LATE`` and send the next, and every TT frame must start within
       6.4 ns of its entry time without ``LATE_LAUNCH``. The run must end
       without an assertion, with the guard of every entry and every frame
       and counter checked against the model. The shortest allowed cycle,
       512 ns, leaves no offset outside the interval of any stream, so a
       table with one entry must be refused there as ``INTERVAL``.
   * - ``step_guard``
     - A running schedule in a 50 us cycle with two ports sending 9,216-byte
       BE frames into port 2, whose table has two pairs of entries 5 us
       apart, so the wire is idle between them. Each round moves the
       position from between a pair to 3 us before an entry, by a
       ``TIME_SET`` forward, a ``TIME_SET`` backward and a new cycle length,
       and sends that entry's TT frame after the move. Every TT frame must
       start within 6.4 ns of its entry, ``LATE_LAUNCH`` must read zero, no
       BE frame may start between the move and the entry, and the guard of
       every entry, every frame and counter are checked against the model.
       Two rounds by default (``+ROUNDS``). Buffer refusals of the jumbo
       frames are judged against the model's bounds.
   * - ``tt_time_wrap``
     - A running schedule in a 65,536 ns cycle, which divides 2^64, with
       three entries of port 2 at 15, 32 and 50 us. A ``TIME_SET`` puts the
       time 60 us into the fourth cycle below 2^64, and the time then runs
       through the wrap to 0, which is handled as a step. One TT frame is
       sent for every entry of the cycle before the set and of the five
       cycles from the set to one after the wrap, and all 18 must leave at
       their entries. ``TIME_CYCLE_NUM`` must read 0 just after the wrap.
       The guard of every entry, every frame and counter are checked against
       the model.
   * - ``host_tkeep``
     - Host input frames with a hole in ``tkeep``, an empty last beat, a
       partial beat before the last or a last beat not starting at byte 0,
       each between good frames, with and without gaps. Every broken frame is
       counted as ``CODE`` on port 8 and every good frame is forwarded.
   * - ``reset_tx_last_beat``
     - Transmit-domain resets timed to the word before, at and after the
       terminate of one port's frame while the other ports' frames are cut
       up to 137 words before their end, and frames dispatched during the
       reset. Every copy is complete, never started, or cut and followed by
       idle, and the counters agree (``RESET_DROP`` or ``SENT``).
       Later frames are forwarded and the free and lost cell counts return
       to their idle values.
   * - ``sync_target``
     - Four sync masters drifting by up to 100 ppm and re-aligned to within
       5 ns of true time at the start of every integration cycle, a fifth sending arbitrary times and wrong cycle
       numbers, links of 0.5 to 2 us with an upstream correction, the core
       clock 95 ppm slow, 110 cycles of 50 us. From the tenth cycle on the
       switch time stays within 20 ns of the correct masters' midpoint.
       Every reading, average, rate, state and counter against the model,
       and ``SYNC_STEPS`` and ``SYNC_COLLECTION`` after every close, as in
       every test that judges closes with the synchronization model. Its counter check at the end includes the synchronization
       counters, which count the closes after the last master cycle as short.
   * - ``sync_faulty``
     - A master sending two readings per cycle inside the acceptance window,
       another master's identifier from a foreign port and from a foreign
       stream, and malformed frames. Each is counted under its reason and
       the target holds from the tenth cycle on.
   * - ``sync_coldstart``
     - One and two masters at the reset ``MIN_MASTERS`` (no coldstart),
       coldstart with three, two more joining, loss of sync as three drop out,
       recovery from ``LOST`` with four, two cycles with synchronization
       switched off while five masters send, coldstart with five, and
       coldstart with one at ``MIN_MASTERS`` 1. Register reset values, every
       state change and its interrupt, the ``GOOD`` and ``BAD`` counts, the
       short closes and every counter. ``SYNC_STEPS`` rises by one exactly at
       a usable close outside ``SYNCHRONIZED`` whose step, rounded from the
       reported ``SYNC_OFFSET``, is not zero.
   * - ``sync_integrating_loss``
     - Three masters at ``MIN_MASTERS`` 3, ``SYNC_CYCLES`` 8 and
       ``LOSS_CYCLES`` 3. After coldstart one master drops out for two closes,
       which are short and leave ``INTEGRATING`` with ``BAD`` at 1 and 2. Three
       usable closes clear ``BAD`` and count ``GOOD``, and three more short
       closes return to ``COLDSTART`` at the third. The switch then reaches
       ``SYNCHRONIZED`` with three masters. A single short close in
       ``INTEGRATING`` returns to ``COLDSTART`` at ``LOSS_CYCLES`` 1 (written
       with synchronization off) and at ``LOSS_CYCLES`` 0 (written while it
       runs). The state, ``GOOD`` and ``BAD`` after every close, the state
       interrupt and ``irq_o``, ``SYNC_STEPS``, the ``SYNC_LIMITS`` read-back
       and every counter. Every short close must find ``INTEGRATING``.
   * - ``sync_checks``
     - Two masters in coldstart, one 3 s ahead of the switch and one 3 s
       behind, whose offsets must read 0x7FFF_FFFF and 0x8000_0000 in
       ``SYNC_MASTER_OFFSET``. Then a ``TIME_SET`` with records reaching the
       unit 2 and 5 us after it, which are counted as ``STEP`` and leave
       ``SYNC_MASTER_ACCEPTED`` and ``SYNC_MASTER_OFFSET`` unchanged, and
       records 12 and 13 us after it, which are accepted into the collection
       that closes 40 us after the set. Readings, counts and every counter
       against the model.
   * - ``sync_residence``
     - Sync frames in RC0, RC1, BE3 and BE0, untagged and with one or two
       tags, unicast and multicast, under line-rate BE load, and sync frames
       queued behind a 9,212-byte frame while the time is set forward by 1 s
       and back by 3 ms. The forwarded correction equals the received one
       plus the residence time within 6.4 ns. The synchronization counters
       read zero in the counter check, because ``SYNC_ENABLE`` is never set.
   * - ``sync_late_launch``
     - Port 2 carries the entries of a TT sync frame and a TT frame in a
       50 us cycle. A 9,212-byte BE frame is committed under the guard of each
       entry, and a ``TIME_SET`` about 1 us into the BE frame brings the entry
       3 us ahead, so the frame finds the transmitter busy. The sync frame
       leaves as start, preamble, SFD and error character and counts as
       ``LATE_LAUNCH`` (0 bytes) and ``SYNC_LATE`` (stored length), the TT
       frame is sent whole once the wire is free and counts as
       ``LATE_LAUNCH`` and ``SENT``. In the next cycle both leave on time,
       with the sync residence time checked. The counter check follows, with
       the synchronization counters at zero, because ``SYNC_ENABLE`` is never
       set and the unit counts nothing for the sync frames.
   * - ``sync_settings``
     - Writes of ``SYNC_CYCLE_LEN`` and ``SYNC_CLOSE_DELAY`` refused while
       synchronization is enabled, the closes and the open collection still
       at the old settings, then taken while it is off and followed after
       enabling. Host sync frames of one master paused inside the frame,
       12 us without a set (accepted) and 20 us across a ``TIME_SET``, which
       reaches the unit 16 us after the set and counts as ``STEP``. The
       counter check at the end includes the synchronization counters, with
       every close short and the close points moved by the two sets.
   * - ``sync_eight_masters``
     - Seven correct masters at up to 100 ppm and one sending arbitrary times
       on all eight ports for 10 cycles, then six and seven correct masters
       spread over 400 ns for 3 cycles each, so that usable closes keep 4, 5
       and 6 readings and the kept readings lie up to 200 ns from the
       reference. ``SYNC_OFFSET`` against the mean of the kept readings
       within 8 ns, and exactly against the average of the readings shown in
       ``SYNC_MASTER_OFFSET`` (as in every test that follows the closes).
       From the tenth cycle on the switch time stays within 20 ns of the
       correct masters' midpoint.
   * - ``sync_lost_step``
     - The eight masters of ``sync_eight_masters`` until ``SYNCHRONIZED``,
       then the correct ones spread and moved 400 ns ahead, so that
       ``LOSS_CYCLES`` usable but bad closes lead to ``LOST`` with the rate
       held. The next close makes one step, counted in ``SYNC_STEPS``. At
       every close of this test and of ``sync_eight_masters``, the time read
       before and after the close differs by the step of the close, or by
       none, plus the rate before and after it, within 4 ns.
   * - ``sync_negative_step``
     - Four masters that send at their own time, with steps of either sign at
       usable closes: masters 20 us behind at coldstart, 75 and 115 ns behind
       and then ahead while integrating, 20 us behind at the close after
       ``LOST`` (reached through a ``TIME_SET`` while ``SYNCHRONIZED``), 1 us
       behind at coldstart, and 20 us ahead at coldstart after a ``TIME_SET``
       with synchronization off. ``SYNC_WINDOW`` is 500 and ``SYNC_LIMITS``
       0x0002_0103. A last coldstart with the masters 48 us ahead steps
       forward by more than L - D at a close that holds the frames of the
       next master cycle. Every master cycle is closed exactly once, so
       ``SYNC_CLOSES`` rises by one between the frames of one cycle and the
       next, and a collection that holds all four readings raises neither
       ``SYNC_SHORT`` nor ``BAD``. The frames of a cycle join the collection
       that is open in switch time when they arrive. The next close follows
       from the mark of the Integration cycles section, so it has the number
       of the close that made a 20 us step back, and the number after the
       passed-over one after the 48 us step forward. ``SYNC_COLLECTION`` is
       read 1 us after every close, before a passed-over close point, and
       must show that number.
       The state, ``SYNC_STEPS``, the rate and the time moved across each
       close against the model, and every counter at the end.
   * - ``sync_step_collections``
     - The four masters and settings of ``sync_negative_step`` with
       ``SYNC_CLOSE_DELAY`` 30,000 and L 50,000 ns, and the core clock 45 ppm
       fast, in steps whose next close lies on the other side of a close
       point from a time read 5 us after the close. A coldstart close with
       the masters 12 us behind steps back by more than 5.6 us and less than
       D, so the next close is that of c + 1. After a restart with the switch
       set 32 us back, a coldstart close steps forward by more than L - D and
       less than L - 5.6 us. It holds the frames of the next master cycle,
       so the close of c + 1 is passed over and the next close is that of
       c + 2. Then the switch is set to 2 us with synchronization off, the
       masters are re-based on its time 12 us behind it, and synchronization
       is enabled at 5 us. The coldstart close at D is collection 0 and steps
       back by 12 us, so the next close is that of collection 1. A
       ``TIME_SET`` to 1 us made 15 us after that close while
       ``SYNCHRONIZED`` gives m = 16 us, and the masters' frames that arrive
       before the mark are accepted into collection 0, which closes at D.
       ``SYNC_COLLECTION`` 1 us and about 5 us after every close,
       ``SYNC_CLOSES`` and ``SYNC_SHORT`` before and after every close, the
       state, the steps, the rate and the time moved across each close
       against the model, and every counter and the masters' frames at the
       end.
   * - ``sync_step_back_delay``
     - The four masters and settings of ``sync_step_collections`` with the
       core clock 35 ppm slow. A coldstart close with the masters 40 us
       behind steps back by more than D and less than L + D, so the next
       close has the number of the stepped one. After a restart with the
       switch set 100 us ahead, a coldstart close steps back by more than
       L + D, and the next close has the number below it. The masters'
       frames of the next cycle are accepted into that close with no
       ``CYCLE`` drop. ``SYNC_COLLECTION`` 1 us and about 5 us after every
       close, ``SYNC_CLOSES`` and ``SYNC_SHORT`` before and after every
       close, the state, the steps, the rate and the time moved across each
       close against the model, and every counter and the masters' frames at
       the end.
   * - ``sync_step_below_zero``
     - The four masters of ``sync_step_collections``, sending 9 us later in
       their cycle, with D = 30,000 and L = 65,536 ns, which divides 2^64,
       and the core clock 25 ppm fast. The switch is set to 2 us and the
       masters run 75 us behind it, just below 2^64 in their own time.
       Synchronization is enabled at 5 us, and the coldstart close at D
       steps back by 75 us, to about 2^64 - 45 us. The next close point lies
       past 2^64 and must not be reached, and the wrap of the time base must
       place the close of collection 0 at D, which accepts the masters'
       frames of cycle 0. The time, the cycle number and the ns within the
       1 ms cluster cycle are read after the step and after the wrap and
       must be those of the 64-bit time. Otherwise checked as
       ``sync_step_back_delay``.
   * - ``sync_mark_below_delay``
     - Four masters aligned to the switch's time, ``SYNC_CLOSE_DELAY``
       20,000 and L 50,000 ns, in three runs whose mark lies below D:
       synchronization enabled at 5 us after a ``TIME_SET`` to 2 us, a
       ``TIME_SET`` to 3 us made while enabled and before the first close
       (m = t), and a ``TIME_SET`` to 1 us made 15 us after a close while
       ``SYNCHRONIZED`` (m = 6 us). In each the first close is at D and is
       collection 0, so ``SYNC_COLLECTION`` and ``SYNC_CLOSES`` are read
       2 us before and 1.5 us after every close point c x L + D and must
       show c and the closes so far, then c + 1 and one more. The masters'
       frames of cycle c are accepted into collection c with no ``CYCLE``
       drop. Every collection is judged with the synchronization model,
       and the unit must reach ``SYNCHRONIZED`` at the fifth close of the
       two coldstarts and stay there after the last set. Every counter
       against the model at the end.
   * - ``time_increment``
     - ``INCREMENT_FRAC`` alone is staged and changes nothing until
       ``INCREMENT_NS`` is written. At the reset increment, 1.75 ns, about
       1.72 ns, 2 ns and the reset value again, the time and fraction are
       read at once after the write and 20 us later. The cycle w of every
       ``INCREMENT_NS`` write is the cycle before ``BVALID``. In 14 more
       writes, between 1.75 ns, about 1.72 ns and 2 ns, the time is read
       before the write, in one of the cycles w to w + 13, and after it. Every
       two reads must differ by exactly the old increment for each cycle up
       to w + 7 and the new one for each later cycle (Time in the register
       map), with no tolerance.
       At three of them a frame into every port, on lanes 0 and 4 and 10 us
       after a time read, is stamped within 6.2 ns of its start character
       (5.2 ns and the whole-ns register).
   * - ``arrival_rx_reset``
     - Synchronized time set 60 us before bits 31:0 wrap, and frames into
       port 3 (receive clock 150 ppm slow) before, across and after a reset of
       its receive domain alone, while the other ports forward. ``ARRIVAL_LO``
       and ``ARRIVAL_HI`` of port 3 must give the start character of its last
       frame within 5.2 ns plus one core cycle of calibration. That is the
       frame before the reset, then the frame cut by the reset
       (``TRUNCATED``) until the next frame arrives after the wrap. Port 5
       keeps its own value. ``ARRIVAL_HI`` of port 3 read after ``ARRIVAL_LO``
       of port 5 returns port 5's high word, because the latch is shared, and
       a latched high word is kept while a later frame changes it.
   * - ``reset_tx_first_cycle``
     - A transmit-domain reset during 1,000-byte frames on all ports. In the
       first core cycle after the release the host input takes the first beat
       of a frame for port 3 and a ``STATUS`` read is taken. Frames cut or
       dispatched during the reset may count as ``RESET_DROP``, but every frame
       received after the release, the host frame among them, must be sent
       whole, and ``STATUS`` must read ``READY``.
   * - ``reset_first_access``
     - Each reset alone with transfers at its end. A core reset is asserted
       in mid-traffic while most ports send the early part of a 1,500-byte
       frame, and each frame on the pins then must end with an error
       character. A bus write of ``IRQ_ENABLE``, a ``STATUS`` read and a host
       frame wait through the reset and the initialization. No ready output
       may be high in any cycle of the reset, the core must be ready at most
       8,400 cycles after the release, the write must be taken in the first
       cycle in which any ready output is high, the read must return
       ``READY``, and the written value must read back. The receive clocks
       are 200 ppm slow to 200 ppm fast. Further core resets without traffic
       place one 100-byte frame on every port around the end of
       initialization, with its start character on lane 0 at receive edge 1,
       2 or 3, or on lane 4 at edge 0, 1 or 2, counted from the core edge
       after which the AXI4-Lite ready outputs are first high. The edge of
       each frame is taken from its start time, and the ready edge of each
       reset is predicted from the reset before. The resets go on, up to
       ten, until every port has had all six placements. With the tables
       empty, a frame must be counted as ``RX_DROPPED`` or ``MISS`` as the
       ready rule of the specification gives (Clocks, resets and
       initialization). A frame at the edge where the rule allows either
       outcome is counted as it was seen, and the test reports how many of
       those were dropped. Next, the receive reset of port 6 cuts a
       1,500-byte frame (``TRUNCATED``), and a 100-byte frame inside the
       reset and a 1,000-byte frame that starts inside it and runs past the
       release must not be counted, while the other ports forward. The next
       frame of port 6 must be forwarded. Last, every idle port is held in
       receive reset for 20 receive cycles, ten times, and one 100-byte frame
       that misses the tables is placed after each release, with its start
       character on lane 0 at receive edge 2, 3, 6, 7 or 8, or on lane 4 at
       edge 2, 3, 5, 6 or 7, so that every port has each placement once. A
       frame must not be counted, or be counted as ``RX_DROPPED`` or
       ``MISS``, as the receive reset rows of the rule give, and a frame of
       the middle column is counted as it was seen.
   * - ``servo_step_schedule``
     - One sync master 5 us ahead of the switch, ``MIN_MASTERS`` 1, and port 2
       entries at 10,140, 13,000, 15,000 and 20,000 ns of a 50 us cycle, each
       sent a frame per cycle from port 5, with BE at line rate into ports 2
       and 3. Synchronization is enabled 8.5 us into a cycle, and the coldstart
       close at 10,000 ns steps the time by the master's reading (within 6 ns
       of the reading worked out from the frame, ``SYNC_STEPS`` 1, and the
       time read moving by the step within 3 ns). Time reads around the close
       must date the step between 10,044 ns, the latest hand-over that the
       dispatch lead allows, and 10,130 ns. The frame of the entry at
       10,140 ns, handed over before the step, must then start at its entry
       time in the time before the step. The entries at 13,000 and 15,000 ns are passed
       over and not counted, and their frames are discarded as ``TT_LATE`` in
       the next cycle, where new TT frames are refused as ``TT_UNSYNC``. The
       entry at 20,000 ns sends its frame within 6.4 ns in the stepped time.
       After synchronization is switched off the next cycle runs as scheduled.
       Every frame and counter against the model, with 10 TT frames sent and
       2 late on port 2. The coldstart close is also judged with the
       synchronization model (readings, ``SYNC_OFFSET``, state, ``SYNC_STEPS``
       and ``SYNC_COLLECTION``), and the synchronization counters at the end
       hold it and the empty close of the stepped time before synchronization
       is switched off. The guards of the entries on port 2 can hold back the
       BE0 frames of port 0 past their shared threshold. Port 3 has one
       source and an empty table, whose guard before the four cycle starts of
       the run holds back too little to fill the share.
   * - ``high_words``
     - Synchronized time is set 40 us before bit 32 of the ns count changes,
       and one frame arrives on port 0 before the change and one after it.
       ``ARRIVAL_HI`` and ``TIME_NS_HI`` read after the change, without a new
       read of their low words, must return the zero latched by the earlier
       reads. New reads then give a high word of 1 and the model's arrival
       and time within 20 ns.
   * - ``counter_carry``
     - The testbench loads counter rows and continuous time a few frames,
       bytes or ns below a carry into their high words, through the
       behavioral RAM of each counter block and the accumulator of the time
       base, and the model starts from the same values. Each batch sends two
       100-byte frames of stream 420 from port 0 to port 1 and one 80-byte
       frame of the stream with a bad FCS. The stream row (frames, bytes and
       drops) carries in the second batch, the ``FORWARDED`` and ``FCS`` rows
       of port 0 in the third, and the ``SENT`` row of port 1, from a high
       word of 1, in the fourth. For the stream row, the ``FORWARDED`` row and
       the ``SENT`` row, ``CNT_*_LO`` is read just before the carrying batch
       and ``CNT_*_HI`` just after it without a new ``CNT_SELECT``, and the
       high words must be those of the copy taken before the carry. Every
       loaded row read after each batch must match the model in all 64 bits.
       The low words of the stream row are then read, ``CNT_SELECT`` is
       written for the ``SENT`` row, and the high words must be those of the
       ``SENT`` row. Continuous time is loaded 5 us below the carry. ``TIME_CONT_LO``
       latched 1 us before the carry must be within 5 ns of the model, and
       ``TIME_CONT_HI`` read 1 us after it must return the latched zero, while
       eight frames 1 us apart cross the carry. A new read then gives a high
       word of 1 and the model's continuous time within 5 ns. Every frame and
       counter is then compared with the model.
   * - ``register_access``
     - Every register of the main map, the schedule block and the
       synchronization block is read at reset, again after refused writes
       and again after the field writes, and must hold its reset value.
       Offsets between and beyond the listed registers read zero with SLVERR
       and refuse writes, and a write to a read-only register is refused and
       changes nothing. Every read-write register is written with all ones
       (``CYCLE_LEN`` with 10^9 ns in its field) and must read back its
       fields alone. ``TABLE_LENGTH`` takes 1,024 and refuses 1,025 and
       2,047 without setting ``WRITE_REFUSED``. Byte strobes are checked on
       read-write registers, whole-word writes in the synchronization block,
       the two low address bits, and unstrobed bytes of ``IRQ_STATUS``,
       ``TBL_COMMAND`` and ``CNT_SELECT``, which count as zero. A command
       write without ``wstrb[0]`` and table command codes 5 to 7 start
       nothing. ``irq_o`` is checked against ``IRQ_ENABLE``, and a
       ``TBL_COMMAND`` written at eight growing distances behind a
       ``STREAM_WRITE`` must be refused with SLVERR, and start nothing,
       exactly while the write keeps the table busy.
       Reads placed in the cycles s to s + 5 of a ``STREAM_WRITE`` performed
       in s must find ``TBL_STATUS.BUSY`` and ``STATUS.TBL_BUSY`` set in
       s + 1 to s + 3 alone, and a read performed in the cycle of a write
       returns the value held before it. A read and a write of
       ``SYNC_WINDOW`` offered in the same cycle are served write first after
       a read, and read first after a write to either block.
       ``CNT_SELECT`` refuses row 144 of the ingress and egress blocks and
       block 3, keeping its last copy, and takes row 143 and stream 4,095.
       With the schedule started, a ``STREAM_WRITE`` to the active bank
       returns ``LOCKED`` with its stream, sets ``TBL_DONE`` and
       ``WRITE_REFUSED`` and leaves the record and ``TBL_RES_*`` unchanged,
       and refused ``BE_RATE`` and ``BE_BURST`` writes each set
       ``WRITE_REFUSED`` and change nothing. A single-bit injection into the
       buffer data, armed while idle, must read 1 in ``ECC_INJECT`` until one
       unicast frame is written, and then log exactly one corrected error
       with ``ECC_CORR`` and ``INJECT_DONE`` set and every other log empty. A
       second injection counts 2 and keeps ``ECC_FIRST``, a clear of RAM 1
       leaves the log of RAM 0, and a clear of RAM 0 empties it. A queue link
       injection with three frames held by the stalled host output must log
       one corrected error under 8,192 times port 8 plus the cell. Last, a
       BE0 quantum of zero on port 7 must count as 1,518 bytes against a BE1
       quantum of 3,036, checked as in ``class_order`` after a 9,000-byte BE5
       frame has held the port while both queues fill. The same shares must
       hold with a single-bit queue link error armed before the traffic and
       armed in the backlog, and each such injection must log exactly one
       corrected error of port 7.
   * - ``admission_limits``
     - Buffer admission and the BE bucket at their exact limits. The host
       output is stalled behind a 600-byte frame, longer than its 512-byte
       window, so no frame to the host frees a cell. Port 1, with a BE0
       share of 2 reserved and 12 shared cells, fills its 14 cells. A 2-cell
       frame that finds one cell left is refused as ``BUFFER`` and returns
       its cell, and the next 1-cell frame is taken. Port 2, with 3 reserved
       cells and a threshold of 0, takes exactly 3 cells. The bucket of
       port 1 (rate 0, burst 1,060 bytes) is charged by the frames that
       buffer admission refuses, so the frames after them are refused as
       ``BE_RATE``, and the bucket of port 3 (burst 199 bytes) refuses a
       200-byte frame and takes a 199-byte one. Host frames of 9,213
       (``OVERSIZE`` with 9,212 bytes counted), 9,212, 59 and 18 bytes go to
       port 5. ``FREE_CELLS`` must read 8,192 less the held cells during the
       stall and 8,192 after it, and ``FREE_CELLS_MIN`` must clear on a write
       without strobes. A second stall finds every charge returned. A third
       stall runs with 7,858 cells reserved for the TT class of the host port,
       which leaves a shared pool of 20 cells. Ports 1 and 2 empty the pool,
       and port 3 still gets its 4 reserved cells and no more. The model
       follows the charge of each port and the pool cell by cell. Last, the
       BE buckets of port 6 in banks 0 and 1 (rate 0, bursts of 200 and
       1,000 bytes) are used in turn by changing ``ACTIVE_BANK`` while the
       schedule is stopped, and each bank must keep its own bucket. The
       classification corners follow. A TPID of 0x9100 is no tag, an outer
       0x88A8 or 0x8100 tag with VID 0 takes the port's default VID, and the
       PCP rewrite changes the outer tag alone and leaves untagged frames
       unchanged. Host frames with every ignored ``tuser`` bit set are
       forwarded, and ``tuser[0]`` on the last beat alone marks a frame bad.
       Last, an RC0 stream with an interval of 4,000 ns and a jitter of
       500 ns is sent frames at 0, 3,700, 7,300, 7,800, 11,400 and
       11,700 ns. The frames at 7,300 and 11,400 ns must be policed, which
       holds only when a frame inside the jitter allowance moves ``next``
       from ``next`` and a policed frame moves nothing.
   * - ``policing_edges``
     - RC policing and the BE buckets at their exact edges. Host frames are
       placed in exact core cycles with the time base at its reset increment,
       so frames 23 cycles apart arrive exactly 40 ns apart. A host frame
       takes the time of the edge that samples its first beat, the cycle
       after the transfer, and ``ARRIVAL`` of the host port must read that
       time. Five RC streams with intervals of 520 to 2,001 ns and jitters
       of 0 to 2,000 ns (one equal to its interval, one larger) are sent
       frames exactly at ``next`` less the jitter, which conform, 1 ns
       before it and one cycle before it, which are policed. An RC frame of
       ``max_len`` plus one byte is forwarded from the host and from a link,
       because ``max_len`` belongs to TT streams. An RC frame of 9,217 wire
       bytes is ``OVERSIZE`` and moves nothing, and one of 9,216 bytes
       conforms and moves ``next``. The schedule then runs a 100 us cycle
       with empty tables and BE traffic into port 0, and two commits switch
       between banks whose buckets do not refill. A host frame arriving in
       the last cycle before the first boundary is refused by the bucket of
       the old bank, one arriving in the first cycle of the second boundary
       takes the 400 bytes that the bucket of bank 0 kept through the other
       bank's epoch, and a 1,500-byte frame into port 6 that arrives 100 ns
       before a boundary uses the old bank's bucket. Every frame's verdict
       is checked against the one the stimulus was built for.
   * - ``mac_start_in_frame``
     - A start character inside a received frame on every port. A whole
       frame that begins at that start character, in place of byte 64, 60 or
       8 or of the terminate, with both frames started on lane 0 or 4 in
       every pairing, must be ignored, and the cut frame counts as ``CODE``
       with its bytes less four (60, 56, 4 and the whole frame). A start
       character on any lane in the data or in the FCS, with the rest of the
       frame after it, gives ``CODE`` in the same way and no further event.
       The good frames between them are forwarded, and ``FREE_CELLS``
       returns to its idle value.
   * - ``policing_wrap_short_cut``
     - Frames cut by an idle or a start character 0 to 8 bytes after the SFD,
       with the start on lane 0 and on lane 4, each followed by a good frame.
       Port k takes the cuts after k bytes and port 0 also those after 8, so
       the ``CODE`` row of each port shows the counted length of one cut, the
       bytes received less four, or zero for four bytes or fewer. No cut may
       start a frame or count as ``RX_DROPPED``. A ``TIME_SET`` then puts the
       time 30 us below 2^64 in a 100,000 ns cluster cycle, which does not
       divide 2^64, so the last cycle before the wrap is 51,616 ns long.
       ``TIME_CYCLE_NUM`` and ``TIME_CYCLE_NS`` must read floor(t / L) modulo
       2^32 and t mod L after the set and after the wrap. Host TT frames of
       seven streams arrive one core cycle inside and outside their window
       edges in the short cycle and in cycle 0, nine cycles before the wrap
       and in the first cycle after it, and link TT frames arrive about 50 ns
       either side of the wrap. Three RC host streams (intervals of 520 to
       2,000 ns, jitters of 0 to 2,000 ns) are sent frames exactly at their
       edge and one cycle before it, with the wrap between frames. One RC
       link stream with a 20 us interval is sent frames 17 and 21 us after a
       frame from before the set, in continuous time, and 1 us either side of
       its next edge past the wrap. Every verdict must be the one planned
       from the specification's modulo arithmetic, and ``ARRIVAL`` of the
       host port must read the last host frame's time before and after the
       wrap.
   * - ``irq_ecc_logs``
     - Interrupt status bits against their clears, and the ECC logs. A
       ``STREAM_WRITE`` performed in cycle s completes in s + 3, so reads of
       ``IRQ_STATUS`` placed in single cycles from s + 1 to s + 8, by halving
       and again on both sides of the edge, must read ``TBL_DONE`` set from
       s + 4 on. Clears of ``TBL_DONE`` are then performed one cycle before,
       in and one cycle after the cycle that sets it, once with the bit clear
       and once with it set beforehand. The bit must read set after the first
       two and clear after the third, and ``irq_o``, with ``TBL_DONE`` alone
       enabled, must follow the bit one cycle later in every cycle from s - 2
       to 8 cycles after the set, so it never falls when a clear meets the
       event. For the logs, two frames wait for the stalled host output behind
       a 600-byte frame, one with a single-bit and one with a double-bit error
       in its first beat, in both orders. The single-bit injection also arms
       the queue links, so the link to the frame behind the corrected one is
       corrected as well. Once the output is released, the buffer data log
       must count one error of each kind, with ``ECC_FIRST`` holding the
       earlier and ``ECC_LAST`` the later at different addresses, the queue
       link log one corrected error of port 8, the cell link logs nothing, and
       ``IRQ_STATUS`` must read exactly ``ECC_UNCORR`` 0, ``ECC_CORR`` 0 and 3
       and ``INJECT_DONE``. ``ECC_CLEAR`` written with zero changes nothing,
       and each RAM's bit empties that log alone and leaves ``IRQ_STATUS``. A
       1,500-byte frame with a single-bit and then a 200-byte frame with a
       double-bit error in its first beat go to all nine ports, and the nine
       copies of each frame read its beat close together. The second injection
       is armed once the first frame is stored, so that it goes to the second
       frame. The buffer data log must count nine errors of each kind, with
       the correctable one in ``ECC_FIRST`` and the uncorrectable one in
       ``ECC_LAST``, while every copy of the second frame ends with an error
       and every copy of the first leaves whole. Last, host frames to the host
       output carry a single-bit error in their first beat, in cycle f. The
       specification binds no cycle from f to the error, and the design reads
       it first in f + 54 or f + 55 from frame to frame, so every trial is
       accepted when some cycle f + u fits all that it shows, with
       ``ECC_CORR`` alone enabled: ``irq_o`` in every cycle from f + 1 to 40
       cycles past the latest u seen, the log and ``IRQ_STATUS`` after it,
       and any ``ECC_CORR_COUNT`` read. The log and the bit must change in
       f + u and ``irq_o`` one cycle later. Each trial is aimed with a
       latency seen before, picked at random, and trials are repeated until
       reads have fallen in f + u - 1 and f + u, clears of the buffer data
       log in f + u - 3 to f + u, and clears of ``ECC_CORR`` one cycle before,
       in and one cycle after f + u - 1 with the bit clear beforehand. A clear
       of the log before f + u must leave the error logged, and one in f + u
       must empty it. With the bit set beforehand, a read of
       ``ECC_CORR_COUNT`` in the cycle of the clear tells a clear that meets
       the event from one after it, and clears one cycle before, in and at
       least one cycle after f + u - 1 are checked as for ``TBL_DONE``. A kind of trial whose cycles are not
       all met in six trials per cycle fails. The saturation of the
       error counts is not reached, because a 32-bit count needs 2^32 injected
       errors and each injection takes a register write and a frame.
   * - ``counter_snapshot``
     - Copies of counter rows at line rate. Port 0 sends 3,000 frames of 64
       bytes of an RC0 stream with an interval of 100 ns to port 1, so its
       frames are forwarded and policed in turn, while ports 2 to 7 send as
       many at line rate to themselves. The stream row, the ``FORWARDED`` and
       ``RC_POLICED`` rows of port 0 and the ``SENT`` row of port 1 are loaded
       through the testbench a few hundred frames and bytes below a carry into
       their high words, and are selected in turn throughout the traffic. One
       group of four copies in eight is read with its six words in random
       order, 200 to 400 ns apart. In every copy the bytes must be 60 per
       frame counted since the load, frames must never fall, and ingress and
       egress rows must show no drops. The frames and drops of the stream row
       must be the forwarded and policed frames of one prefix of port 0's
       frames in the model's order. That prefix, and the frames of the other
       rows, must lie between the frames whose last byte was sent 2 us before
       the ``CNT_SELECT`` write was performed and those whose last byte was
       sent 200 ns after it. Each row must be read both before and after its
       carry. Every frame and counter is then compared with the model.
   * - ``tt_multicast_slot``
     - Two TT streams to ports 1, 2 and 4 in a 100 us cycle. Two frames of
       each fill all six slots while the schedule is stopped, and a third
       frame of one stream counts as ``TT_SLOT_FULL``. The schedule starts
       so that the activation margin passes over both entries on port 2 and
       one on port 4. In the next cycle a frame of stream 610 finds room on
       port 1 alone and one of 611 on ports 1 and 4. Each is forwarded to
       those ports only, counts as ``FORWARDED`` and moves no counter of the
       full ports, and a further frame of each counts as ``TT_SLOT_FULL``.
       ``TT_SLOT_FULL``, ``TT_LATE`` and ``TT_EMPTY`` of every port are read
       before and after that cycle's entries and must match the model
       (``TT_LATE`` 2, 4 and 3 frames on ports 1, 2 and 4), and one frame of
       each stream then leaves all three ports. BE0 frames of up to 9,216
       bytes run at line rate to ports 1 and 4, so every TT frame is checked
       against its entry time and every lower-class frame against the guard.
       In the next twelve cycles every entry is empty, and RC0 frames to
       port 2 end from 2,000 to 900 ns ahead of its first entry (1,518 bytes)
       and from 700 to 40 ns ahead of its second (64 bytes). A frame that
       does not leave ahead of the entry must start no earlier than T + E,
       less 3.2 ns for the lane and 1 ns for the image of T, and no later
       than 30.4 ns after the later of T + E and 160 ns past its decision,
       taken as 512 ns after its last byte. Some frames must leave
       ahead, and some must be held that were queued in time for T + E.
   * - ``class_wait_drr``
     - The wait of a higher class on port 7. A BE0 frame of 9,216 or 1,518
       bytes is on the wire with a BE1 frame queued behind it, and an RC0,
       RC1 or BE5 frame is queued from 3 us to 0.2 us ahead of the BE0
       frame's end, then from 600 ns before to 400 ns after it in 25.6 ns
       steps, across the point where the port takes the BE1 frame. Then the same classes arrive every 2.9 us behind a line-rate
       BE0 and BE1 backlog. Counting a frame as queued 512 ns after its last
       byte, each higher frame must start within 248 byte times, the 12 ns
       gap and the 160 ns fetch latency of the later of its queuing and the
       point where at most 248 byte times remain ahead of it, 6.4 ns allowed
       for the lane. One queued 160 ns or more before the end of the frame on
       the wire must follow it within 15 bytes, and no lower frame may be
       taken after a higher one was queued. The sweep must put frames both
       right behind the frame on the wire and behind the BE1 frame. The
       deficit round robin follows, with BE0 and BE1 quanta of 300 and 1,000
       bytes. BE2 from three ports holds the port for 73 us while four ports
       queue about 30 KB each of BE1 and BE0, jumbo frames and lengths at
       the quanta among them, so every frame is queued before the first
       choice. After a third of them have left, the quanta change to 0
       (1,518 bytes) and 700. The order of BE1 and BE0 departures must be
       exactly the one that the specification's round robin gives for the
       queued frames. The first turn and the turn that first uses the new
       quanta are free, but a turn that uses them must start after the
       write. A BE0 quantum 10% off must not give the same order.
   * - ``table_status_cycles``
     - The cycles in which the status bits of a table command are set. Each
       write is performed in a known cycle s, and ``irq_o`` is sampled in
       every cycle from s - 4 to s + 64. In each trial one read of
       ``IRQ_STATUS``, ``TBL_STATUS``, ``STATUS`` or ``TBL_RES_CTRL`` is
       placed in a single cycle, from s (s - 3 for the schedule registers) to
       two cycles past the last event. With the schedule stopped the writes
       are a ``STREAM_WRITE``, a ``STREAM_READ``, an ``INSERT`` of a new and
       of a present key, a ``DELETE`` and a ``LOOKUP`` of a present and of a
       missing key, the codes 5 to 7 and a ``LOOKUP`` performed in s + 2
       behind a ``STREAM_WRITE``. With the schedule started on bank 0 they
       are a ``STREAM_WRITE`` to the active and to the shadow bank and the
       refused ``BE_RATE``, ``BE_BURST``, entry and ``TABLE_LENGTH`` writes
       of the active bank. A command that completes must read ``BUSY`` and
       ``STATUS.TBL_BUSY`` from s + 1 up to its completion. From the read in
       which ``BUSY`` is 0 on, it must read its status code, its stream where
       the specification names one (``LOOKUP`` and ``LOCKED``), ``TBL_DONE``
       and, for ``STREAM_READ``, the record in ``TBL_RES_CTRL``. Until then
       the values of the command before it must stay. A performed
       ``STREAM_WRITE`` must complete in s + 3. The specification gives no
       completion cycle for the other commands and for a ``STREAM_WRITE``
       refused as ``LOCKED``, so any cycle from s to s + 60 is accepted and
       the one found is reported. ``WRITE_REFUSED`` of a ``LOCKED`` write may
       be set at the lock check in s or with the completion. It must be set
       in s for ``BE_RATE`` and ``BE_BURST``, and from s - 2, when the
       schedule block takes the write, to s for the entry and
       ``TABLE_LENGTH`` writes. The codes 5 to 7 must set no status bit and
       change no field of ``TBL_STATUS``, and the ``LOOKUP`` refused as busy
       must leave the completion of the ``STREAM_WRITE`` as it is alone. With
       the traced bit alone enabled, ``irq_o`` must rise two cycles after the
       event that the reads find. Clears of each bit are
       then performed one cycle before, in and one cycle after the cycle that
       sets it, with the bit clear and set beforehand, and the bit must stay
       set when the clear meets the event. A clear cannot be performed before
       s + 2, so clears that would fall earlier are counted and not run. The
       locked record and registers must be unchanged, and every counter is
       compared with the model.
   * - ``rx_dropped_init``
     - A core reset while every port receives the shortest frames, from the
       word sampled at the first receive edge after the release to 3 us after
       ``STATUS.READY``. A frame has 0 to 6 bytes after the SFD, and frames
       follow each other at 5-byte gaps, the shortest gap that a 10 Gb/s
       receiver must take, with starts on lane 0 and lane 4. One frame in ten
       has a bad preamble and one in thirty of the others a bad SFD. The
       receive clocks run from 200 ppm slow to 200 ppm fast, and each port
       must see at least 512 frames in the initialization (about 1,080 are
       sent). A ``STATUS`` read waits through the initialization, and the core
       edge after which the bus ready outputs are first high places every
       start against the initialization rows of the table of frames at the
       end of a reset. The ``RX_DROPPED`` row of each port must hold no bytes
       and a frame count between the frames of the first column plus every
       bad frame and that number plus the frames of the middle column. The
       frames after the table's edges, with the middle column taken as the
       counter shows, are then compared with the model as ``RUNT`` frames of
       their stored length, and a few frames per port are forwarded.
   * - ``make test-macros``
     - The silicon build, with ``HG_RAM_MACROS`` defined and the register
       file models of ``syn/models``, built in ``build/test_macros`` and run
       with ``forwarding``, ``line_rate_64``, ``tt_gap_drop`` and
       ``ecc_multicast``. These read RAMs of both wrappers and of both macro
       kinds that ``hg_top`` maps to (``fakeregfile_128x64`` and
       ``fakeregfile_32x46``), among them the MAC FIFOs, the ingress
       staging RAM, the buffer, queue, TT slot and dispatch table RAMs and
       the counters. The models drive random read data after every read
       clock edge without a read, so a wrapper that lets a macro see such an
       edge and still uses its read data fails these tests. Each test checks
       what it checks in the flop build. Tests that load a counter row by
       hierarchical path reach only the flop array and are not run here.
   * - ``host_arrival_stamps``
     - The arrival time of host frames. The host input holds ``tvalid`` high
       and offers each beat in the cycle after the handshake of the beat
       before it, so the ingress port has reason to hold back the start of a
       frame: four sync frames still kept, or the previous frame not yet
       closed. Sync frames of 60 to 260 bytes with zero to two tags go back
       to back, two to five at a time, to the host output, which is always
       ready. The arrival in continuous time that each copy's correction
       field shows must lie within 1 ns of the rising edge that ended the
       first beat's handshake, with continuous time taken from
       ``TIME_CONT_LO/HI`` beside ``TIME_NS_LO``. Runs of two to five
       ordinary frames of 60 to 180 bytes, every third run behind two sync
       frames, are followed 300 core cycles after the last beat by a read of
       ``ARRIVAL_LO/HI`` of port 8, which must give the last frame's first
       beat within 1 ns. Every sixth sync run and every fifth ordinary run
       have five idle cycles between frames. Sync frames also arrive at line
       rate on ports 0 and 1, port 1 with 5-byte gaps, and the arrival in
       their correction fields on the host output must lie within 5.2 ns of
       the start character. No test reaches a full frame queue of the
       ingress port, because the specification gives no way to fill it.
   * - ``tt_admission_after_set``
     - TT admission while the time base works out the cycle position again.
       ``SYNC_ENABLE`` is 0 and the schedule stopped, with a 10,000 ns
       cycle and two TT streams per port, window 1,000 to 2,000 ns, served
       on the port three above by entries of their own, one for the frames
       early after a change and one for the later frames, because an entry
       sends one frame. ``TIME_SET`` is performed in a chosen core cycle
       so that the time becomes 1,010 ns into a cycle (twelve times), 910 ns
       (three times) or 1,930 ns (three times), and every port sends a frame
       whose start is sampled 9 to 100 ns after the set takes effect and one
       150 to 790 ns after it. Frames inside the window must be admitted in
       the cycle of their arrival and frames outside it counted as
       ``TT_WINDOW``. A sync master then steps the time by 40 ns to about
       1,010 ns into a cycle at the close that makes the state
       ``SYNCHRONIZED`` (``SYNC_CYCLES`` 1), with frames 25 to 100 ns after
       the step, and ``CYCLE_LEN`` changes to 12,500 ns at 1,010 ns into a
       cycle of either length, with frames 20 to 90 ns and 200 to 690 ns
       after the write. The specification gives no latency for that write,
       so these frames start at least 20 ns after it. After each case the
       time is set back two cycles and the schedule runs through the
       frames' cycle, whose entries must send every admitted frame on time.
       A frame with a wrong admission cycle would be counted as ``TT_LATE``
       or stay in its slot, and no frame may be counted as ``TT_LATE``.
       Every counter is compared with the model.
   * - ``time_set_burst``, ``cycle_len_burst``
     - Receive traffic through bursts of time base writes. ``SYNC_ENABLE`` is
       0 and the schedule stopped. Every port sends unicast BE frames of 60 to
       300 bytes to another port, the even ports with 5-byte gaps and the odd
       ones with the deficit idle count, receive clocks 87.5 ppm slow to
       87.5 ppm fast. The host input sends such frames back to back to the
       host output. After 2 us of traffic a burst of ``TIME_SET_HI`` writes
       (after one ``TIME_SET_LO`` write) or of ``CYCLE_LEN`` writes is
       performed, and the traffic runs 3 us more. The bursts are 300 writes
       back to back (2 core cycles apart), 37 writes 44 core cycles apart and
       writes 20 to 60 core cycles apart, chosen by the seed, over about the
       same 2,755 ns. The lengths written range from 512 ns to 10^9 ns. Every
       frame must leave its destination exactly once and unchanged, which is
       checked by the id each frame carries, and then by the model, and no
       frame may be counted as ``TRUNCATED``, ``RX_DROPPED`` or any other
       receive error. After each burst ``CYCLE_LEN`` must read the last
       length, ``CYCLE_VALID`` must be set, the time read in a known cycle
       must follow from the last set taking effect 8 cycles after its write
       (or be unchanged by the length writes), and the cycle number and ns
       within the cycle must follow from that time and length.
       ``IRQ_STATUS`` may hold ``TBL_DONE`` alone, and every counter is
       compared with the model. Lost frames are reported by input and by
       their start against each burst.
   * - ``tt_admission_set_burst``
     - TT admission while the time of a running schedule is set again and
       again. ``SYNC_ENABLE`` is 0, with a 50,000 ns cycle. Every port sends
       TT frames to the port three above, on one stream with the window 2,000
       to 4,000 ns and six with the window 20,000 to 22,000 ns, each served by
       an entry of its own from 30,000 ns on. Around each burst every port
       also sends BE frames of 60 to 200 bytes to the next port at line rate.
       In each of 12 rounds a burst of ``TIME_SET_HI`` writes, made 6,000 ns
       into a cycle, moves the time to 10 or 600 ns after the later window
       opens, 200 ns before it opens or 40 ns before it closes, in the same
       cycle. Made 26,000 ns into a cycle, it moves the time back to 400 ns
       after the opening. Two rounds move the time to 300 ns after the opening
       three cycles on and to 500 ns after it more than 2^32 ns on. A burst is
       32 writes back to back (2 core cycles apart), 16 sets 40 or 60 core
       cycles apart, six sets 150 apart, four sets 600 apart or three groups
       of four, and in three bursts one set in the middle goes four cycles
       back. TT frames arrive ahead of the burst, 10 to 110 ns after a set
       inside it and 12 ns to 2.3 us after its last set. A frame is judged
       in the timeline in force at its conversion, which the specification
       bounds at 0.5 us after the arrival. The test accepts the timeline of
       the last set before the arrival and that of every set up to 0.5 us
       after it. A frame is sent only where all of them, 8 ns either side,
       give the same verdict and admission
       cycle, and none is within 8 ns of a cycle edge. Frames inside their
       window must be sent by the entries of their admission cycle and frames
       outside it counted as ``TT_WINDOW``. No frame may be counted as
       ``TT_LATE``, every BE frame must be forwarded and the receive status
       rows of every link must read zero. Every counter is compared with the
       model.
   * - ``tt_admission_set_burst_host``
     - The rounds of ``tt_admission_set_burst`` with the TT frames sent by the
       host input to port 2 and the BE frames on the links. Each host frame
       must give the same verdict for any arrival up to 200 ns after its aim,
       because the host input may hold a first beat for reasons of its own.
   * - ``tt_admission_inside_burst``
     - TT frames that start inside bursts of ``TIME_SET_HI`` writes whose
       sets move the time to different places, judged by the rule and bounds
       of ``tt_admission_set_burst``. The setup is that test's, with ten
       streams per port in window B and three in window C, 49,600 to
       49,980 ns, whose entries precede the window and so serve the cycle
       before their own. In each of nine rounds a burst of groups starts
       6,000 ns into cycle c. The groups are four sets 40 or 60 core cycles
       apart, single sets 600 apart, three sets 150 apart, 24 sets back to
       back and eight sets 60 apart, with 150 to 600 core cycles between
       groups, and the last round is 300 sets back to back. A group puts the
       time inside window B of cycle c or c + 1, outside it, four cycles
       back, more than 2^32 ns on, or 40 to 100 ns before the end of window
       C. In some groups each set carries on the time of the group's first
       set, so a frame of window C that arrives early in the group lies in
       cycle c while the time reaches cycle c + 1 before the position is
       valid again. The last set puts the time inside
       window B of cycle c, clear of the entries from 30,000 ns on. After
       each set every port in turn sends a TT frame, from 10 ns after the set
       to seven eighths of the time to the next one, with at least 500 ns
       between the TT frames of a port. BE frames fill the links between
       them, of 60 to 200 bytes, and of 60 bytes with 5-byte gaps in the last
       round. The frames that start between the first set and 80 core cycles
       after the last are counted as inside the burst. Frames inside their
       window must be sent by the entries of their admission cycle in cycle c
       or c + 1, and frames outside it counted as ``TT_WINDOW``. No frame may
       be counted as ``TT_LATE``, every BE frame must be forwarded, the
       receive status rows of every link must read zero, and every counter is
       compared with the model. After each round the test reports the
       ``TRUNCATED`` and ``RX_DROPPED`` counts that rose on each link and the
       admitted TT frames that have not left.
   * - ``tt_admission_inside_long_burst``
     - The rounds of ``tt_admission_inside_burst`` with one group of sets 44
       core cycles apart, so the position stays invalid for the whole burst,
       each set carrying on the time of the first. The bursts are 37 sets
       (2,755 ns) from 18,800 ns into the cycle, with BE frames of 60 bytes
       and 5-byte gaps and then with BE frames of 60 to 200 bytes and the
       ordinary gaps, and 20 sets (1,454 ns) from 19,400 ns with 60-byte
       frames and 5-byte gaps. Every frame converted in such a burst is
       divided, so it is placed 24 core cycles after its conversion. Every frame that follows the one before it by 5 bytes or
       more must still be
       received (XGMII receive), and the checks are those of
       ``tt_admission_inside_burst``.
   * - ``bank_after_set``
     - The bank of frames after the time base moves back within the retire
       interval, with a 25,000 ns cycle. Three BE streams, from port 0, port 1
       and the host, go to other ports in each bank. Four TT streams from port
       2 to port 3 have the windows 2,000 to 5,000 and 8,000 to 9,500 ns in
       bank 0 and 8,000 to 9,500 and 19,000 to 20,500 ns in bank 1, with the
       same entries in both banks. A commit to bank 1 is followed 1,500 ns into
       its boundary cycle by a ``TIME_SET`` to 1,200 ns into the cycle two
       before it. A commit back to bank 0 is followed 1,500 ns into its
       boundary cycle by a ``CYCLE_LEN`` write that puts the time about
       1,200 ns into the cycle before it. Frames of a cycle before the boundary
       must take the retired bank until ``since`` leaves the boundary cycle,
       taken as 9,426 core cycles after the first cycle at the boundary, and
       the active bank from then on, as the bank rules under Epoch state give.
       The specification does not give that cycle exactly, so frames keep
       1.2 us from it. Each frame's port mask or ``TT_WINDOW`` verdict must be
       the one of its bank, and the admitted TT frames must be sent by the
       entries of their admission cycle. Every counter is compared with the
       model.
   * - ``walker_far_set``
     - The seek of the table walker after a time set that moves the cycle
       number by 3 x 2^29 and a few cycles, with a 14,000 ns cycle. Outside a
       retire interval ``since`` trails the cycle number by 2^30, so after
       such a set it lies ahead of the new cycle number as a signed
       difference, and only ``since_held`` keeps the cycle in the active bank.
       Three TT streams from ports 0 to 2 have one entry each on port 3 in
       bank 0, at 6,000, 8,000 and 10,000 ns, and bank 1 has empty tables. The
       schedule is started on bank 0 without a commit. TT frames arrive in
       their windows in two cycles, and then a ``TIME_SET`` 1,500 ns into the
       next cycle puts the time 7,900 ns into the cycle 3 x 2^29 + 2 cycles on
       (cycle number 0x60000008). The seek must pass over the first two
       entries of that cycle without counting them, and the third entry must
       send the frame of its stream that arrives after the set. TT frames
       follow in two more cycles, and the schedule is stopped. Every egress
       frame must start within 6.4 ns of its entry time, and ``SENT``,
       ``TT_EMPTY`` and ``TT_LATE`` of port 3, like every other counter, must
       match the model. ``TT_EMPTY`` is also compared with the model 500 ns
       into the cycle after the landing, before its first entry.
   * - ``walker_far_sets``
     - The streams of ``walker_far_set`` on ports 3 and 5, with the bank 0
       entries of port 5 300 ns earlier. Three such sets follow one another,
       3 x 2^29 plus one, three and four cycles ahead of the last, each with
       frames in the landing cycle and the next, so the cycle number passes
       2^32. Then bank 1 gets tables with the entries of stream 1 first, at
       4,700 and 4,600 ns, and is committed at a boundary two cycles on.
       1,500 ns into the boundary cycle, inside the retire interval, a
       ``TIME_SET`` puts the time 6,400 ns into the cycle before the boundary,
       whose entries come from the retired bank 0. After the retire interval a
       set lands at the same place, where the entries come from the active
       bank 1, and a last set moves 3 x 2^29 + 2 cycles ahead with bank 1
       active. In each landing cycle a frame of the third stream must be sent
       by that stream's entry in the bank that the rules give, and the checks
       are those of ``walker_far_set``.
   * - ``set_chain_tt_frame``
     - One TT frame inside a chain of time sets under load, schedule stopped
       and synchronization off, with a 400,000 ns cycle. Every link sends BE
       frames of 60 to 300 bytes with 5-byte gaps to another port. The time
       is set to 200,000 ns into cycle 3, and 2 us later ``TIME_SET_LO`` is
       written once with that time and ``TIME_SET_HI`` 53 times with the same
       value, one write performed every 41 core cycles. A TT frame of 60 to
       260 bytes starts on port 3 320 ns after the first write. Its stream
       goes to port 6, with a maximum length of 300, the window 100,000 to
       300,000 ns and one entry at 350,000 ns. Every timeline of the chain
       places it inside the window of cycle 3, so it must be admitted. Once
       the inputs are quiet the time is set to 320,000 ns into cycle 3 and
       the schedule runs through the entry, which must send it. Every frame
       must be received (XGMII receive), every egress frame is judged by the
       model and every counter is compared with it.
   * - ``set_chain_tt_frame_fast``
     - ``set_chain_tt_frame`` with 600 to 1,200 ``TIME_SET_HI`` writes, one
       performed every 2 core cycles.
   * - ``length_chain_tt_frame``
     - ``set_chain_tt_frame`` with 53 ``CYCLE_LEN`` writes in place of the
       sets, of random lengths from 370,000 to 430,000 ns and lastly 400,000
       ns. Every one of these lengths puts the TT frame's arrival in cycle 3
       and more than 7 us inside its window, so it must be admitted for cycle
       3. Bank 0 is validated again before the schedule runs.
   * - ``set_chain_commit``
     - A commit during a chain of time sets under load, with a 12,800 ns
       cycle and empty tables in both banks. Each link's BE stream leads to
       port + 1 in bank 0 and to port + 3 in bank 1, so the port of every
       copy shows the epoch of its frame. Bank 0 runs and bank 1 is
       validated, and a ``COMMIT`` names the cycle two ahead. From 100 ns
       after the boundary, 36 ``TIME_SET_HI`` writes, one performed every 58
       core cycles, set the time to 1,000 ns into the boundary cycle. Frames
       of the cycle before the boundary must take bank 0 and frames of the
       boundary cycle bank 1. A frame that starts from 0.6 us before the
       first write to the first set may be converted on either side of it,
       and may take either bank. Every frame must be received, and every
       egress frame and counter is judged by the model.
   * - ``length_chain_commit``
     - ``set_chain_commit`` with 36 ``CYCLE_LEN`` writes in place of the
       sets, alternately 12,544 and 12,800 ns and lastly 12,800 ns. Both
       lengths put every arrival of the chain in the boundary cycle. A frame
       that starts from 0.6 us before the first write to the boundary may
       take either bank.
   * - ``recv_chain_min_gap``
     - Receive load through 10 us of ``TIME_SET_HI`` writes, one every two
       core cycles, with the schedule running and a 50,000 ns cycle. Every
       XGMII port receives BE frames of 64 to 68 wire bytes, each start 5
       bytes after the terminate where lanes 0 and 4 allow it (8, 7 or 6
       bytes otherwise), and TT frames of 64 to 68 bytes go next on the link
       without a pause. Every set of a chain gives the same time, 21,000 ns
       into a cycle inside window B (20,000 to 22,000 ns). The first chain
       starts 6,000 ns into that cycle. The second runs from 300 ns after the
       commit point of a commit to bank 1 to 10 us after its boundary and
       sets the time back into the cycle before the boundary. Its sets are
       held while the commit is pending, the time base holds the set time
       from b + 11, and the chain ends 5.7 us before the retire interval
       does.
       Bank 1 opens window B at 23,000 ns and routes each BE stream four ports
       on, so every frame of the chain must take bank 0. A TT frame is judged
       in each timeline in force up to 0.5 us after its arrival and is sent
       only where all give the same verdict 0 to 120 ns after its due time.
       BE frames pause from 1 us before the boundary until 100 ns after the
       first set, and from 2.5 us before the end of the retire interval. No
       frame may be counted as a receive error, each TT frame must get the
       ``TT_WINDOW`` verdict or admission cycle of its timeline and be sent
       by the entry of that cycle, and every counter is compared with the
       model.
   * - ``recv_chain_cycle_len``
     - As ``recv_chain_min_gap``, with two chains of 3,000 ``CYCLE_LEN``
       writes, one every two core cycles from 17,000 ns into a cycle,
       alternating between 49,990 and 50,000 ns and ending with 50,000 ns, no
       commit, and receive clocks 200 ppm fast. A TT frame is sent only where
       both lengths give the same verdict. From 1 us before each chain to
       1 us after it the host input offers 60-byte frames back to back, one
       beat per core cycle, to the host output. The host input may hold them
       back, but each must be forwarded. The test reports how many were
       taken per us inside each chain.
   * - ``recv_chain_end``
     - As ``recv_chain_min_gap`` without the commit. The first chain sets the
       time to 21,000 ns into the next cycle for its first 1,500 writes and
       into its own cycle for the rest, so its TT frames are sent by the
       entries of two cycles. The second is a chain of one time. The load
       runs on for 20 us after each chain, and frames that start 5 to 15 us
       after the first chain must all be forwarded. The longest time from a
       BE frame's start on its link to the start of its copy is reported
       for frames before, inside and after the chains.
   * - ``sync_frames_chain``
     - Sync-type frames at line rate through chains of sets, with the
       schedule of ``recv_chain_min_gap`` running and synchronization off.
       Every XGMII port receives 60-byte frames with EtherType 0x88B5 and
       type 0x01, 64 bytes on the wire with the gaps of
       ``recv_chain_min_gap``, from 1,000 ns into a cycle to 20 us after the
       last set. In each of two cycles a chain of 3,000 ``TIME_SET_HI``
       writes, one every two core cycles, starts 6,000 ns into the cycle and
       sets the time to 21,000 ns into it every time. In the first cycle the
       frames of the even ports go to a destination that misses and those
       of the odd ports to the port's BE stream, and in the second cycle the
       other way round. No receive error may be counted, every frame must be
       forwarded or dropped as the model says, and every counter is compared
       with the model.
   * - ``sync_frames_chain_mix``
     - As ``sync_frames_chain``, with each frame chosen at random as a
       sync-type frame or an ordinary BE frame of 60 bytes.
   * - ``runt_chain_probe``
     - Runts through one chain of sets with the schedule running. Every
       XGMII port receives runts with 5-byte gaps from 1,000 ns into a cycle
       to the last set of one chain as in ``sync_frames_chain``, then BE
       frames of 64 to 68 wire bytes for 20 us. One runt in eight ends 0 to 4
       bytes after its SFD, and the others take 22 to 40 bytes on the wire.
       Every frame must be received. On each port ``RUNT`` must count every
       runt sent, with its stored length as bytes (zero for those that end 0
       to 4 bytes after the SFD), ``FORWARDED`` every other frame, and no
       other reason any frame. Every forwarded frame must leave on its port,
       and every counter is compared with the model.
   * - ``lower_chain_stopped``
     - Lower classes through chains of time sets with the schedule stopped
       and ``CYCLE_LEN`` at its reset value. Every XGMII port receives
       frames of 60 to 64 bytes, each starting 20 to 40 bytes after the
       terminate ahead of it (about 70 % of line rate), half of them chosen
       at random as sync frames (EtherType 0x88B5, type 0x01) and the others
       ordinary, all in a BE0 stream to the next port. 500 ns after the
       load begins ``TIME_SET_LO`` is written once and ``TIME_SET_HI`` 3,000
       times, one performed every two core cycles, every set giving the time
       1 ms ahead of that at the first. 8 us after the last write a second
       chain of 2,041 sets gives a time 5 us back, and the load runs on for
       8 us. No frame may be refused under any reason, and every frame must
       be forwarded once and intact to the next port. Each copy must start
       at most 2 us after its frame, the sum of the conversion, placement,
       admission, egress backlog and fetch latency bounds with room for a
       few frames of its own link. Over the middle half of each chain every egress port must
       start the copies of all frames that its link started in that half up
       to 2 us before its end. Every sync frame must leave whole, with its
       correction field raised by the time between its starts on the two
       wires to within 6.4 ns, and ``LATE_LAUNCH`` and ``SYNC_LATE`` must read
       zero on every port.
   * - ``lower_chain_stopped_buffer``
     - As ``lower_chain_stopped``, with ordinary BE frames alone, each
       starting 12 to 16 bytes after the terminate ahead of it, and chains
       of 2,875 and 1,450 sets (10 and 5 us). The BE0 share of every link is
       4 reserved cells with a shared threshold of 60, twice the frames that
       a link can start within the latency bound, so no frame may be refused
       as ``BUFFER`` while lower classes run at line rate.
   * - ``sync_launch_backlog``
     - Lower-class sync frames at their projected spacing, with ``CYCLE_LEN``
       at its reset value and the schedule started on empty tables in both
       banks. Every XGMII port sends sync frames at the smallest gap for
       the next port's BE stream, three in four of 68, 88, 108, 73, 93 or
       113 bytes and the others of 60 to 64 bytes. The links are faster
       than an egress port sends, so every egress port stays backlogged and
       each sync frame gets the launch time W(len) + G after the one ahead
       of it. After 68, 88 and 108 bytes that is 3 bytes later than the
       earliest start the gap rules allow, and after 73, 93 and 113 bytes
       it is the wire time with a 15-byte gap. The load runs in 12 stretches
       of about 5 us, each ended by a ``TIME_SET`` that leaves synchronized
       and continuous time with different fractions, and pauses for 2.5 us
       after each set. Two rounds follow, each with 60 to 64-byte frames at
       gaps of about 20 to 40 bytes, half of them sync frames, and a chain
       of one ``TIME_SET_LO`` and 622 ``TIME_SET_HI`` writes of one value,
       one every two core cycles, from 500 ns after the load starts, and
       the same chain 8 us after its last write. No frame may be counted as
       ``LATE_LAUNCH``, ``SYNC_LATE`` or ``BUFFER``, every frame must leave
       its egress port once and every sync frame whole, and the residence
       time in each correction must be within 11.6 ns (the arrival error of
       XGMII receive and the start error of a TT frame) of the time between
       the start characters on the two links. At least 1,000 pairs of sync
       frames must leave at their projected spacing, and every counter is
       compared with the model. A cut sync frame is reported with the
       length and start of the frame ahead of it.
   * - ``runt_chain_sets``
     - Runts at the smallest gap through chains of time sets and of
       ``CYCLE_LEN`` writes, with synchronization off, the schedule stopped
       and one BE stream, VLAN 1, routed to the host. In each round every
       XGMII port receives frames in random order, each start 5 bytes after
       the terminate where lanes 0 and 4 allow it: half of them end 0 to 4
       bytes after the SFD, 45 % are runts of 18 to 44 wire bytes with a
       good FCS and 5 % are 64-byte frames of the stream. The writes start
       500 ns after the traffic, one performed every 2 core cycles, and the
       traffic goes on for 3 us after the last write. The first round has no
       writes. Six rounds write ``TIME_SET_LO`` once with a time 1 ms ahead
       and then ``TIME_SET_HI`` with the same value, 900 times in the first
       and 300 to 900 times at random in the others. Three rounds write ``CYCLE_LEN`` 300 to 900
       times, 999,000 and 1,000,000 ns in turn, ending with 1,000,000 ns. No
       frame may be lost. On each port ``RUNT`` must count every runt and
       every frame that ends 0 to 4 bytes after its SFD, with the stored
       length as bytes, ``FORWARDED`` every good frame, and no other reason
       any frame. Every good frame must leave the host output once, whole,
       with its ingress port and stream, and nothing may leave a MAC port.
       The stream counts the good frames as accepted and the runts as
       dropped. Every counter is then compared with the model.
   * - ``runt_chain_long``
     - Frames that end within their FCS through one long chain of time sets,
       with the settings and stream of ``runt_chain_sets``. XGMII ports 0, 3
       and 6 receive frames at the smallest gap of ``runt_chain_sets``, 97 %
       of them ending 0 to 4 bytes after the SFD and 3 % good 64-byte frames
       of the stream, and the other ports receive one good 64-byte frame of
       the stream every 300 to 700 ns. A first round of 3.5 us has no writes.
       In the second, 500 ns after the traffic starts, ``TIME_SET_LO`` is
       written once with a time 1 ms ahead and then ``TIME_SET_HI`` 12,000
       times with the same value, one write performed every 2 core cycles
       (41.7 us), and the traffic goes on for 3 us after the last write. Starts
       on ports 0, 3 and 6 must come 16 ns apart or less on average. No frame
       may be lost, and the checks of ``runt_chain_sets`` apply on every port,
       so no ``TRUNCATED`` or ``RX_DROPPED`` may be counted.
Unit testbenches and proofs
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Bench or proof
     - What it covers
   * - ``dv/unit/buffer``
     - Allocation, free and release in the same cycles at low free counts,
       exhaustion and refill of every free list, single and double-bit errors
       in each link copy and in data with cell counts afterwards, write-back
       of a corrected link (one report, the word clean on the next read, a
       second flip in the same word corrected again), one error under walks
       of its cell from five ports, three requested in the same cycle (a
       single-bit error in copy B, a double-bit error in copy B over a
       single-bit error in copy A, and a single-bit error in copy A found by a
       later pop, each reported once and written back once, every walk
       answered with the right link), same-cycle descriptor write, read and
       release of one handle, random traffic from nine ports.
   * - ``dv/unit/classifier``
     - A walk forced to revisit a bucket, a full-table insertion refused with
       the table unchanged, lookups at one per cycle against a model while
       moves run, the header parser.
   * - ``dv/unit/policer``
     - Every drop reason in order, RC streams on several ports in the same
       and consecutive cycles, a stream silent for 3 s, time steps between
       frames, BE buckets with no refill while their bank is not active.
   * - ``dv/unit/policer`` (``rc_stress``, ``rc_pair``)
     - The RC policer alone at four and at two streams. Frames are read,
       handed over and updated at random under the handshake of the admission
       pipeline, and ``conform_o`` is compared in every cycle with a model of
       virtual scheduling. A stream may become idle at any time after its
       ``next`` has passed, so the model keeps every state the stream can be in
       and drops those that give another verdict. In the paced phase time
       advances by up to 70 us a cycle and by 262 us in one cycle of eight. In
       the stale phase it advances by up to 2 ms a cycle, so streams go stale
       and are swept while their frames are in flight. A stream must be idle
       2^29 ns after its ``next``. Each phase runs 400,000 cycles. The run
       fails unless each of these occurs at least 20 times: a read of a stream
       whose write is decided in the same cycle, a read of one whose write is
       in flight, a handover in the cycle of an update of the same stream, a
       sweep read of a word whose write is in flight, and a sweep write
       withheld after an update.
   * - ``dv/unit/dispatch``
     - One port's dispatcher with its slot pipeline and the scrubber, against
       a model of the tables, the slots, the queues and the wire, at 16 and
       1,024 entries. Lower classes at line rate with the schedule stopped,
       an entry served from the previous cycle, late and missing frames under
       jumbo lower-class load, gap drops, a table of one entry, a forward
       step, entries held behind a busy egress port (``late_hold``), a commit
       to the other bank, the scrub sweep and entries 1 us apart that find no
       frame. Starts with cycles of 512 to 7,000 ns leave the first entry
       several cycles ahead, and at up to 1,200 ns lower-class frames must be
       committed while it is still three cycles away (``short_start``). Steps, time sets and
       cycle length changes at 512 and 1,200 ns fall into the seek after a
       start and into a running schedule (``short_step``), and a cycle just
       under 2^30 ns leaves the first entry more than 2^30 ns ahead
       (``long_start``). ``set_chain`` runs 3,000 time sets 2 core cycles
       apart with the schedule stopped and frames of 60 to 64 bytes on every
       queue, half of them sync frames, and requires line rate over 4,000
       cycles inside the chain, every lower-class launch in the timeline of
       the cycle before its fetch. The bench holds the transmit side of an
       egress port, with a transmit count 60 ppm slow against continuous
       time, the time bridge and the launch conversion, and
       ``launch_spacing`` queues back-to-back sync frames of 60 to 130 bytes
       for 60,000 cycles: every two launches less than 4,096 ns apart must lie
       at least as many whole lanes apart as their launch times. The
       production size runs a full table with entries 1 us apart and
       ``short_start``.
       Every entry's outcome, handle and launch time is checked against the
       model, and no lower-class frame may meet an entry. No lower-class
       frame may be taken while a queue of a higher class holds a frame
       queued three or more cycles earlier. In ``gap_drop`` the port can take
       a BE0 frame two cycles after a BE3 head was dropped, while the next
       BE3 head is still being fetched.
   * - ``dv/unit/reconfig``
     - The reconfiguration controller, validator and schedule registers with
       the eight dispatch tables and a stream table model, at 64 streams and
       16 entries and at 4,096 streams and 1,024 entries. Every validator
       result alone with its port and index, ``next_cycle`` and the largest
       gap read back, the write locks, stream and entry writes in progress at
       a ``COMMIT`` or ``VALIDATE``, the commit refusals, ``ABORT`` two and
       three cycles after the commit point, a step held across an
       activation, the retire interval and the writes that clear the
       validated state. The production size also validates full tables in
       both banks. A third configuration checks that stream table commands
       and BE rate writes report their bank writes and the cycles in which a
       write is in progress.
   * - ``dv/unit/mac``
     - The XGMII receiver with the ingress input behind it. Frames of 0 to 20
       and of 56 to 80 bytes after the SFD, started on lane 0 and on lane 4,
       are cut by an idle or a start character or ended by a terminate with a
       good FCS. Every frame must give exactly one end word with its status,
       the empty flag when four bytes or fewer follow the SFD and its bytes
       less four, and the ingress input must hand on the same status with a
       length of those bytes, 0 for a frame within its FCS. The receive FIFO
       is left out, so the receiver is never held back. A second
       configuration (``ready``) runs the whole MAC behind the reset
       synchronizers of the top level, with the core clock at 575 MHz and the
       receive clock 200 ppm slow, nominal or 200 ppm fast. A ready flag set
       at a random core edge meets 400 frames on lanes 0 and 4, and receive
       resets of one to eight cycles meet 400 more at edges 1 to 13 after
       their release. Each frame must be lost, counted as dropped or taken as
       the specification gives for a zero-delay simulation (Clocks, resets
       and initialization).
   * - ``dv/unit/counters``
     - The counter blocks with one MAC in front, its drops fed to all eight
       receive ports. From before the core reset is released until 200
       cycles after the counter sweeps end, the receiver gets a start with a
       bad SFD and a terminate in every two words, with its clock 200 ppm
       fast, which is the fastest it can drop. Each port's ``RX_DROPPED``
       frames must equal the drops that reached the core side, and at least
       256 drops must have been held at once. A queue discard of 8,192
       frames on every port in one cycle must then read back exactly. The
       production configuration sweeps 4,096 streams (about 560 drops held),
       and a second one sweeps 8,192 streams, close to the longest
       initialization (about 1,110 held).
   * - ``formal/buffer``
     - Cell and reference-count conservation at two ports and 16 cells,
       including a pop and a splice on one list in adjacent cycles (bounded,
       depth 32). An induction would need every cell tied to exactly one
       place (a free list in the link RAM, the prefetch FIFO, a pop in
       flight, a chain being written, a frame of the harness or the return
       path), and those invariants are not written.
   * - ``formal/classifier``
     - A cuckoo move never hides a present key, at 8 entries, from any
       consistent starting table (k-induction, depth 4). The harness ties
       the insertion engine's path registers and reads to the table, and
       these invariants are proved with the properties and the engine's own
       assertions. The harness holds a request until it is taken, as the
       engine requires.
   * - ``formal/dispatch/hg_guard.sby``
     - The guard limit alone, with free projected starts and entry times
       within 2^30 ns. A lower-class frame committed under the limit ends,
       with its wire time, the largest gap and the launch error, by the
       entry time (k-induction, depth 8).
   * - ``formal/dispatch/hg_overlap.sby``
     - One port's dispatcher at 8 table entries, with free time, queue
       heads, slot answers and egress readiness. Every lower-class frame
       committed while the schedule runs ends, with its wire time, the
       largest gap and the launch error, by the time of the next unresolved
       entry, and a sent TT frame resolves its entry at the entry time
       (k-induction, depth 10, with schedule stops allowed). The entry
       resolved next lies at or after the end of every lower-class frame
       committed while it was ahead (bounded, depth 28, and depth 32 in a
       narrowed environment). This check has no induction, because an entry
       held for more than about 2^31 ns behind a scrub discard that the
       egress port does not take reaches the 32-bit compare with a wrapped
       time, and the environment sets no bound on that wait. The task
       ``invariants`` checks the dispatcher's own assertions with schedule
       stops allowed and a port that takes no fetch in the cycle after one
       it took, as the egress port does (bounded, depth 20). The lower-class
       selector dequeues at most every other cycle only because of that
       pause. These assertions have no induction either, because with sync
       frames at the heads and the egress port taking every fetch it may,
       the wire projection can run ahead of time without bound.
   * - ``formal/dispatch/hg_slot_outcome.sby``
     - Slot pipeline and slot service with two streams, and the egress port,
       projection and counters free. A watched frame leaves its slot only as
       sent by an entry of its admission cycle, as ``TT_LATE`` for a later
       entry, or as ``SCRUBBED``, and an entry of a later cycle that finds it
       does not end before it is discarded (k-induction, depth 6). The
       harness ties the slot words, the request in flight and the service
       state to the watched frame, and these invariants are proved with the
       properties and the assertions of both units. ``commit_ready`` is
       free, so ``a_fetch_held`` shows that an offered fetch stays offered
       and unchanged until it is taken, whatever the projection does.
   * - ``formal/dispatch/hg_slots.sby``
     - Slot pipeline and slot service with two streams, one of them idle,
       targets below 4 and the egress port always ready. A watched frame is
       sent only by an entry of its own cycle, discarded only as ``TT_LATE``
       for an entry of a later cycle or as ``SCRUBBED``, and an entry of a
       later cycle does not end while the frame is still in its slot
       (bounded, depth 18, with the assertions of both units). The harness knows the frame by its handle, which
       repeats after 8,192 enqueues, so the check cannot be made unbounded
       here. ``hg_slot_outcome.sby`` proves the same properties.
   * - ``formal/reconfig/hg_reconfig.sby``
     - Commit controller and epoch fan-out to two ports, with free commands,
       validations and bank writes, and synchronized time that advances by
       one or two ns per core cycle or steps outside the step hold. Both
       ports hold the same epoch state in every cycle, a flip leaves the bank
       of every cycle near the boundary unchanged and happens only from the
       pending state, a pending commit activates unless the schedule stops,
       steps are held while it is pending, an armed commit has a validated
       shadow bank and the active bank of a running schedule is never
       writable (k-induction, depth 12), with the assertions of both units.
   * - ``dv/tb/hg_tb_guard_check.sv``, ``dv/tb/hg_tb_slot_check.sv``
     - The same properties as concurrent assertions, bound into every
       dispatcher and into the top level of every top-level test. The slot
       check keeps a reference of each port's slots and also checks every
       slot answer and every TT fetch against it.

The proofs read the RTL with ``FORMAL`` defined and without ``SYNTHESIS``,
so the checking logic that synthesis leaves out is read as well. Under
``FORMAL`` the assertion macros of ``hg_assert.svh`` give clocked immediate
assertions, because yosys-slang reads neither implications nor ``$stable``.
A property with an implication uses ``HG_ASSERT_IMPLIES`` (``|->``) or
``HG_ASSERT_NEXT`` (``|=>``), which give the same concurrent property in
simulation, and ``$stable(x)`` is written as ``x == $past(x)``. ``HG_COVER``
gives nothing in the proofs, whose covers are in their harnesses.

Mutants
-------

``dv/mutants/mutants.tsv`` lists one-line faults planted deliberately to
measure the tests. Each row names the line, the original and mutated text and
the test expected to catch it. ``make mutants`` applies each fault to a copy of
the tree and runs that test. The test is a top-level test, a unit testbench
with all its configurations (``unit-<name>``) or with the configurations
named after a slash and joined by ``+`` (``unit-classifier/small``). Only
the configurations that the rows name are built for the mutants. A mutant that the test does not catch needs a new
test or a proof that it is equivalent.

The rows of one testbench are built together into a single copy of the tree.
There each mutated line stands next to its original, and the run argument
``+MUTANT=<n>`` selects row ``M<n>`` (the constant, the parenthesized
expression or the whole statement that the fault changes is chosen at run
time). Every row is still run alone against its own test. Top-level tests
are run with ``+STOP_ON_ERROR``, so the first error ends the run with the
failing result line that the test would otherwise print at its end. The unit
testbenches have no such option and run to their end. A row whose line
cannot be written this way, or whose testbench does not build so, is built
in a copy of its own. A build error or a run past the wall-clock limit
counts as a survivor, never as a kill.

A row whose test is ``eqy`` is proved equal to the original module by eqy.
A row whose test is ``miter`` is proved equal at the module's outputs by
SymbiYosys on a miter of the two modules, both reset in the first step.
Without a ``dv/mutants/<id>.miter`` file the proof is by PDR. With one, the
miter also compares every register except those the file lists as
``differs``, adds the file's properties over them, and is proved by
k-induction.

Coverage
--------

``make coverage`` builds the top-level testbench a second time with
Verilator's line, branch and user coverage and runs every top-level test
with it. The testbench's own code, except the cover points, is built
without coverage counters, because only ``rtl/`` is counted and the
counters slow every run. The unit testbenches are built the same way and each of their
configurations is run. The runs share the job slots of make (four when make
runs alone), the tests of ``SLOW_TESTS`` first, and ``verilator_coverage``
merges their data. Each test may run twice as long as its limit in
``make test``.

In ``make ci`` this run also gives the test verdicts. They are counted as
``make test`` counts them, with ``dv/known_failures.txt``, and a failure,
crash or time-out fails the test target.
Only files under ``rtl/`` are counted. A line is covered when a statement
block or ``case`` item that contains it has run. Both arms of every ``if``
and every conditional operator are branches, each counted once. The target
fails when lines or branches are below 90% in total, when a cover point
below is missed, or when a run ends without writing its coverage data. A
test that fails its checks still contributes its coverage and is reported
by name. Assertion failures do not stop a coverage run, so a test with one
is also reported as failed.

Code is excluded only by a line of ``dv/coverage_exclusions.tsv``, which
names the files, the scope and the reason. A scope is the whole file, the
code inside one preprocessor condition, one function, every function that
returns from inside an ``if`` or ``case`` (Verilator 5.052 counts none of
their branches), or the lines matching a pattern. The per-folder figures
are printed, and ``build/coverage/uncovered.txt`` lists every line that is
not covered.

Cover points
------------

A cover point is either an ``HG_COVER`` property in the RTL, named by its
module and label, or a covergroup of the testbench module ``hg_tb_cover``,
which is bound into ``hg_top`` in the coverage build only. A covergroup is
named by group and coverpoint, and each of its bins must be hit.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Hit when
   * - ``ingress.reason``
     - Every ingress counter reason is counted at least once, one bin per
       reason from ``FORWARDED`` to ``RX_DROPPED``, the last from the
       receivers' drops before the core.
   * - ``egress.kind``
     - Every egress counter kind is counted at least once, one bin per kind
       from ``SENT`` to ``SYNC_LATE``, from the egress ports, the dispatchers
       and the queue manager's discards.
   * - ``schedule``
     - A validation ends, a commit is activated, a commit is refused, a
       commit is pending past its commit point, and the active bank flips
       while the schedule runs.
   * - ``timing``
     - A time step or set takes effect, the synchronization servo steps the
       time, and a TT frame is fetched with a launch time.
   * - ``hg_sync_cycles.c_mark_below_delay``
     - The close points are found from a mark below D, so the next close is
       D itself, the close of collection 0.
   * - ``hg_cuckoo_insert.c_revisit``
     - An insertion walk reads a bucket it has visited before.
   * - ``hg_cuckoo_insert.c_path_too_long``
     - An insertion walk reaches its length limit.
   * - ``hg_cuckoo_insert.c_long_move``
     - An insertion moves more than one entry.
   * - ``hg_cuckoo_insert.c_full``
     - An insertion is refused because the table is full.
   * - ``hg_free_lists.c_splice_to_empty``
     - A released chain is spliced onto an empty free list.
   * - ``hg_dispatch.c_position_hold``
     - A lower-class frame waits because the schedule runs and the cycle
       position is not valid.
   * - ``hg_mac_tx.c_underrun``
     - A transmit FIFO runs dry inside a frame.
   * - ``hg_mac_tx.c_sync_late``
     - A sync frame that would start late is replaced on the wire by its
       start, preamble, SFD and an error character.
   * - ``hg_egress_port.c_sync_edited``
     - A sync frame leaves with its correction field edited.

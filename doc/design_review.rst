Design review
=============

This document lists the faults found in the microarchitecture, the RTL and
the specification. Each row gives the failing case, its severity, the fix and
the test, proof or run that covers it. Identifiers stay fixed, because the
testbench refers to some of them.

Severity is high for a lost, duplicated, late or corrupted frame or a hang,
and medium for a missed budget or target.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - The guard check used the projected end of the committed frame but not
       the current time plus the fetch latency. An idle port at 300 ns before a
       TT entry started a 1,518-byte BE frame that overlapped the slot by
       about 1 us.
     - high
     - A frame's projected start is the later of the committed end plus the
       largest gap and now plus the fetch latency. The fetch latency is
       bounded because every shared RAM port is arbitrated round-robin.
     - Dispatcher assertion ``a_start_after_lead``, egress assertion
       ``a_fetch_latency``, top-level tests ``tt_guard`` and ``tt_accuracy``
       (TT start error and no lower-class frame inside any entry's guard).
       ``make formal``: the guard arithmetic proved by k-induction
       (``formal/dispatch/hg_guard.sby``) and the overlap property on one
       dispatcher, bounded at depth 28 (``formal/dispatch/hg_overlap.sby``),
       also run as SVA in every top-level test (``hg_tb_guard_check``).
   * - DR-02
     - A TT window closing after its dispatch offset let a frame miss its
       slot and leave one cycle late.
     - high
     - The validator requires the entry outside the window plus frame time,
       admission latency and lead. Each frame carries a target cycle, and
       older frames are dropped as late.
     - Top-level test ``tt_window_wrap`` (entries inside and at the end of
       their window's interval refused, wrapped intervals, each frame of a
       window that wraps sent in the cycle after its arrival).
   * - DR-03
     - A splice onto a free list with a pop in flight put the popped cell
       back on the list and leaked the spliced chain.
     - high
     - A splice never goes to a list with a pop in flight, and pops of a list
       wait until a splice's write is visible.
     - ``make formal`` (buffer conservation), unit test ``unit-buffer``.
   * - DR-04
     - A cuckoo walk that revisited a bucket planned moves that overwrote a
       key it had already relocated.
     - high
     - A walk that revisits a bucket is abandoned and retried on a new
       random path, then refused without change.
     - ``make formal`` (cuckoo), unit test ``unit-classifier``.
   * - DR-05
     - The dispatcher lacked the sync flag and TT frame length, so a sync
       frame had no launch tag and the guard after a TT frame was undefined.
     - high
     - Queue links and slot entries carry length and sync flag.
     - Queue heads and slot entries carry both. Top-level test
       ``sync_residence`` (sync frames in RC0, RC1 and BE queues under load,
       correction against the residence time). The TT half is in
       ``tt_guard`` (a TT stream of sync frames, two TT entries back to back
       with BE queued behind them).
   * - DR-06
     - A commit refused for loss of sync after its commit point left ports
       on different tables.
     - high
     - The commit point is the point of no return.
     - Top-level test ``reconfig_corners`` (loss of sync 500 ns before the
       commit point refused, 500 ns after it activated on every port).
       ``make formal``: the epoch proof by k-induction
       (``formal/reconfig/hg_reconfig.sby``), every port's epoch equal in
       every cycle and a pending commit always activated.
   * - DR-07
     - The validator did not check the old table's last entry against the
       new table's first entry across the activation boundary.
     - high
     - The validator checks that pair.
     - Top-level test ``reconfig_refusals`` (the pair refused 1 ns short of
       the spacing and taken at it), ``reconfig_corners`` (a 1,500-byte frame
       on the wire across the boundary, the next entry at the limit) and
       ``reconfig_target``.
   * - DR-08
     - A time step while sync frames were queued added the step to their
       residence time.
     - high
     - Residence time uses continuous time.
     - Top-level test ``sync_residence`` (sync frames queued behind a
       9,212-byte frame while the time is set forward and back, correction
       checked).
   * - DR-09
     - Resetting one side of a gray-pointer FIFO let the other side read
       stale words and close a cut frame as good.
     - high
     - Each FIFO side holds itself in reset until it has seen the other
       side's reset and release, so both pointers restart together.
     - Top-level tests ``reset_core``, ``reset_tx``, ``reset_rx``.
   * - DR-10
     - A double-bit error in one copy of a cell link ended a free list
       although the other copy was good.
     - high
     - The bad copy is repaired from the good one. Cells are lost only when
       both fail, and the accounting is reduced.
     - Unit test ``unit-buffer`` (errors injected in each copy).
   * - DR-11
     - A sync frame's launch tag at now plus the lead was outside the guard
       check.
     - high
     - Sync frames are tagged at their projected start.
     - Lower-class selection assertion ``a_launch_sync_or_floor`` (an
       offered frame carries a launch time exactly when it is a sync frame or
       the first frame after an empty entry) and the projection.
       Top-level test ``tt_guard`` (minimum-size sync frames of every lower
       class swept across the guard of each entry, residence time checked).
   * - DR-12
     - The descriptor RAM was read three times per frame, the reference
       counts had two writers, and slot RAMs needed two reads and writes per
       cycle.
     - high
     - Egress ports are the only descriptor readers, the release pipeline
       is the only reference-count writer, and slot operations share one
       read-modify-write pipeline per port.
     - Unit test ``unit-buffer`` (same-cycle write, read and release on one
       handle), ``make formal`` (reference counts).
   * - DR-13
     - The frame budget left out the host port and the counters needed two
       updates per cycle in one RAM.
     - medium
     - Host frames are padded to 60 bytes and counters are split over three
       RAMs.
     - Top-level test ``host_min_size``.
   * - DR-14
     - With a random destination per frame every egress at full load is a
       random walk that overflows any buffer.
     - medium
     - The throughput test uses port permutations with receive clocks not
       faster than the transmit clock.
     - Top-level tests ``throughput_random``, ``throughput_mix``.
   * - DR-15
     - The RC policer's recurrence on 64-bit times did not fit the clock.
     - medium
     - RC policing runs on 32-bit wrapping times with an interlock.
     - ``make synth-unit UNIT=hg_policer`` (+226 ps of setup slack at the
       slow corner after synthesis), top-level test ``rc_policing``.
   * - R2-1
     - A free list that ran low could never be refilled, because splices were
       barred from lists under the pop latency, so exhaustion ended in a hang.
     - high
     - A splice may go to any list with no pop in flight, including an empty
       one, whose head and tail registers are loaded directly.
     - Unit test ``unit-buffer`` (exhaustion and recovery), top-level test
       ``buffer_exhaustion``.
   * - R2-2
     - Two TT frames of one stream could target the first cycle of a new
       schedule, which has one entry for them.
     - high
     - The validator must refuse a set in which the last old-epoch frame of
       a stream present in both banks has no entry of its own after
       activation.
     - Top-level test ``reconfig_refusals`` (the transition refused, and
       taken when the new entry also serves the previous cycle), and
       ``reconfig_target`` (windows moved across the cycle).
   * - R2-3
     - The RC policer dropped every frame of a stream that had been idle for
       more than 2.1 s, because the wrapping compare misread the gap.
     - high
     - An idle bit per stream, set at initialization and by a background
       sweep long before the wrap. Policing uses continuous time, so a step
       cannot misorder the compare.
     - Unit test ``unit-policer`` (3 s idle, steps and time sets).
   * - R2-4
     - A lower-class frame longer than every TT gap blocked its queue for
       good.
     - high
     - The validator records each port's largest usable gap per bank, and
       the dispatcher drops and counts a head frame that cannot fit in it.
     - Top-level test ``tt_gap_drop`` (1,000 entries 1 us apart, 1,518-byte
       BE heads among frames that fit, two other ports at line rate).
   * - R2-5
     - A faulty sync master sending several frames per integration cycle
       defeated the fault-tolerant average.
     - high
     - One reading per master per integration cycle, only from the port and
       stream configured for that master.
     - Top-level test ``sync_faulty`` (two readings per cycle from one
       master, identifiers borrowed from another port and stream, each
       counted, target held).
   * - R2-6
     - The guard check left out the gap before the TT frame, which could then
       start more than 6.4 ns late.
     - high
     - A lower-class frame is committed only if its projected start, wire
       time, largest gap and launch error end by the next entry.
     - Top-level test ``tt_guard`` (64-byte sync frames of every lower class
       swept across each entry's guard in 3.1 ns steps).
   * - R3-1
     - A lower-class frame committed just before the commit point under the
       old bank's guard could still be on the wire at the first entry of the
       new bank, because the 4,096 ns activation margin was shorter than a
       9,216-byte frame.
     - high
     - The activation margin is 12,288 ns, longer than the longest
       lower-class frame plus the egress backlog, the fetch latency and the
       lead.
     - Top-level test ``reconfig_jumbo_commit`` (a 9,216-byte BE frame
       committed just before the commit point, the new bank's first entry at
       offset 0). ``reconfig_refusals`` checks the new margin's ``LATE`` and
       ``SHORT_CYCLE`` limits.
   * - R4-1
     - A stream record write still in progress at the commit point could
       change a bank whose commit was already pending. A
       validation started while the write was in progress could complete
       ahead of it and let the commit arm.
     - high
     - A ``COMMIT`` performed while a write of the shadow bank is in progress
       is refused as ``WRITE_PENDING``, and ``VALIDATE`` completes with SLVERR
       while a ``STREAM_WRITE`` is in progress.
     - Top-level test ``reconfig_races`` (``COMMIT`` and ``VALIDATE`` written
       back to back behind a ``STREAM_WRITE``, and during an entry write).
       Commit controller assertion ``a_commit_shadow_quiet``.
   * - R4-2
     - The outcome of an ``ABORT`` in the cycle of the commit point, of a
       ``VALIDATE`` while an entry command is busy, and the epoch of a frame
       that reaches the ingress port after the boundary following its arrival
       were not stated exactly enough to be tested. The RTL already behaved
       as intended.
     - medium
     - Each outcome is stated in the specification.
     - Top-level test ``reconfig_races``.
   * - R4-3
     - RC and BE frames committed before a start of the schedule were not
       guarded, so an entry within about 7.4 us of the start could find its
       transmitter busy and launch late.
     - high
     - The seek after a start passes over every entry due less than the
       activation margin (12,288 ns) after the start, and no lower-class frame
       is committed until it ends.
     - Top-level test ``schedule_start`` (under BE load of 9,216-byte frames,
       an entry at the earliest offset after a start launched on time, and
       one inside the margin passed over). Table walker assertion
       ``a_start_margin``.
   * - R4-4
     - A forwarded sync frame whose start was late (``LATE_LAUNCH``) left with
       the residence time of its launch time, so its correction was short by
       the lateness and every clock downstream took a wrong time.
     - high
     - The transmitter knows at the start that a sync frame is late. It then
       sends the start, preamble and SFD followed by an error character, drops
       the frame's bytes and reports the frame, which is counted as
       ``LATE_LAUNCH`` and ``SYNC_LATE`` and never as ``SENT``.
     - Top-level test ``sync_late_launch`` (a TT sync frame made late on
       purpose, the error character on the wire and both counts), which also
       counts the ``LATE_LAUNCH`` cover point of ``make coverage``.
   * - R4-5
     - A write of ``SYNC_CYCLE_LEN`` or ``SYNC_CLOSE_DELAY`` while
       synchronization ran let records be checked against the old collection
       number for about 70 core cycles.
     - high
     - Both registers refuse a write while ``SYNC_ENABLE`` is 1 (SLVERR and
       ``IRQ_STATUS.WRITE_REFUSED``).
     - Top-level test ``sync_settings`` (writes refused while enabled and
       taken while disabled).
   * - R4-6
     - A host sync frame whose input paused for more than 8,192 ns inside the
       frame across a step gave a reading that mixed times from before and
       after the step.
     - high
     - The ingress port marks every frame in flight when a step or set takes
       effect, and the synchronization unit counts a marked record as
       ``STEP``.
     - Top-level test ``sync_settings`` (a host sync frame paused across a
       time set, counted in ``SYNC_DROP_STEP``).
   * - R4-7
     - A double-bit error in a queue link discarded the rest of the queue but
       kept the discarded frames' admission charge and left their cells out
       of ``LOST_CELLS``. Repeated errors used up the share of the frames'
       ingress port and class until every frame of it was refused, with
       nothing visible to software.
     - high
     - Each queue counts the cells of the frames it owns per ingress port. A
       discard returns their charge and adds them to ``LOST_CELLS``, with the
       ``CELLS_LOST`` interrupt. A multicast frame is owned by the queue of
       its lowest-numbered destination, so it is counted once. The recovery
       is a core reset after the traffic has stopped. The ownership rule was
       replaced under R5-1.
     - Top-level test ``queue_ecc`` (the error repeated until the port's
       share would have been used up, forwarding and counters checked).
   * - R4-8
     - An entry that came due while the slot service still waited for the
       wire with the frame of the entry before it was withdrawn at its entry
       time and passed over, neither sent nor counted. Its frame stayed in
       the slot and was discarded as ``TT_LATE`` in the next cycle. Found as
       a failure of the table walker assertion ``a_entry_held`` with a TT
       frame due 2 us after a late TT sync frame.
     - high
     - After its seek the table walker holds a due entry until the slot
       service takes it, however late, and passes no entry over. An entry
       handled more than one cycle after its time gets a launch time a whole
       number of cycles later, which has also passed, so no launch time can
       wrap. The rule is stated under Entry time and the dispatch lead.
     - Top-level test ``sync_late_launch`` (a TT sync frame and a TT frame
       made late by time sets, both handled in order). Dispatch unit test
       ``late_hold`` (entries held within a
       cycle and more than two cycles behind, outcomes and launch times
       against the model). ``a_entry_held`` also checks that the stream and
       target cycle stay stable.
   * - R4-9
     - After a time set left synchronized and continuous time with different
       fractions of a ns, the table walker's continuous time of the next
       entry alternated by 1 ns from one evaluation to the next. Each change
       restarted the settling of the guard limit, so no lower-class frame
       was committed while the schedule ran. A 9,212-byte BE frame that
       fitted its gap on a port with a late TT sync frame stayed queued for
       more than 400 us.
     - high
     - The walker keeps the guard time of an entry and moves it only when
       the newest result is earlier, or more than 1 ns later, keeping the
       result at most 1 ns after it. The table walker assertion
       ``a_next_time_steady`` checks that the held time of an entry moves at
       most once in 16 cycles. The rule is stated under Lower classes and
       the guard.
     - Top-level test ``sync_late_launch`` (the BE frame after the time sets
       committed in its gap).
   * - R5-1
     - After a double-bit error in a queue link, a discarded copy of a
       multicast frame was counted only when its queue belonged to the
       frame's lowest-numbered destination. When only other ports' copies
       were discarded, the frame kept its cells and its admission charge
       until a core reset, and no register showed them, so software could
       not tell a shrinking buffer from a busy one.
     - high
     - Each queue counts the cells of every frame it holds per ingress port,
       and a discard returns the charge and adds the cells to
       ``LOST_CELLS`` for every discarded copy. A frame discarded in two
       queues by two independent errors is counted twice. The free lists
       then cut the add to the cells outside the lists that are not lost,
       take a surplus back from ``LOST_CELLS`` when a freed frame would
       exceed it, and the admission stops a reserved charge at zero. The
       rule and the invariant are stated under Queue link errors. The
       assertions ``a_free_lost_out`` (free lists) and
       ``a_cell_conservation`` (buffer manager) check the counts in every
       cycle.
     - Top-level test ``queue_ecc_multicast``.
   * - R5-2
     - No register gave the peak buffer occupancy. ``FREE_CELLS`` sampled
       by software gave only a lower bound and missed short peaks.
     - medium
     - ``FREE_CELLS_MIN`` holds the lowest free count since the last write
       or reset. It is updated in every cycle from the count that
       ``FREE_CELLS`` reads, and any write loads the count of that cycle.
       The rules are stated under Buffer occupancy.
     - Top-level test ``registers`` (reset value, clear and a new minimum)
       and the throughput tests (peak occupancy from ``FREE_CELLS_MIN``).
   * - R5-3
     - The controller takes the commit point three core cycles after
       synchronized time reaches it, and the specification said only "the
       cycle in which the commit point is reached". An ``ABORT`` performed
       four cycles after the time base reached the commit point still won, so
       a test could not predict the outcome of a write aimed at a given cycle.
     - medium
     - None in the RTL. The two register stages through which the controller
       reads the time base keep the cycle number difference and the
       comparison off the time base's output paths at 575 MHz. The delay, the
       schedule block's take cycle and the outcome of ``ABORT``, ``VALIDATE``
       and shadow writes in each cycle around the commit point are stated
       under Cycle timing, with the way to find that cycle from
       ``TIME_NS_LO`` or a ``TIME_SET_HI`` write and the increment.
     - Top-level test ``reconfig_races``. Reconfiguration unit test (an
       ``ABORT`` taken two cycles after the commit point wins, one taken
       three cycles after it is refused, and the commit is pending from the
       third cycle).
   * - R5-4
     - The specification said that a ``STREAM_WRITE`` completes "within a few
       core cycles", and it dated the ``WRITE_PENDING`` check by the cycle in
       which the ``COMMIT`` is performed, which for a schedule register is
       five cycles after the check is made. A test expected to see
       ``TBL_STATUS.BUSY`` after the response of a ``COMMIT`` written back to
       back behind the write, which cannot happen.
     - medium
     - None in the RTL. The cycles in which a ``STREAM_WRITE`` and an entry
       write are in progress, the reads that see ``BUSY``, and the earliest
       ``COMMIT`` and ``VALIDATE`` that are refused because of them are
       stated under Cycle timing.
     - Top-level test ``reconfig_races``.
   * - R5-5
     - With the limits of R5-1, a step that counted cells twice after a
       single queue discard (the head frame counted again, say) would be
       absorbed by the cut of the lost count, the take-back on a splice and
       the reserved charge clamp, and no check would fail, because the
       conservation checks hold by construction once the limits apply.
     - medium
     - The buffer checker of the testbench fails a run on any cut or
       take-back unless the run sets up a double count (``+DOUBLE_COUNT``).
       The reserved charge clamp has no such check.
     - Every top-level test, and ``queue_ecc_double_fault`` with the
       limits allowed.
   * - R6-1
     - The fault-tolerant average scaled the sum of each close by the
       reciprocal of the previous close's kept count, and the first close
       after reset by zero. While the readings lay within a few ns of each
       other the offset stayed inside the model's 8 ns tolerance, so only a
       change in the number of masters showed the error.
     - high
     - The reciprocal is taken after the kept count is registered, and
       assertion ``a_factor_of_kept`` ties it to the kept readings.
     - Every sync test recomputes ``SYNC_OFFSET`` exactly from the readings
       in ``SYNC_MASTER_OFFSET``. ``sync_eight_masters`` keeps four, five
       and six readings in turn.
   * - R6-2
     - The close points after a step were worked out from the time after the
       step. A step back by more than the 38 core cycles from a close to its
       step taking effect, and by less than D (seen with -71 and -115 ns),
       put the next close at the point just closed, so the same collection
       closed a second time, empty, and was counted in ``SYNC_CLOSES``,
       ``SYNC_SHORT`` and as a bad close. A step forward that left the next
       close point less than D ahead did the same to the next collection
       when the close had already taken that cycle's frames.
     - medium
     - The next close after a step or set is at least D after the last close
       on continuous time, so no cycle that started before the last close is
       closed again (the mark under Integration cycles). Assertion
       ``a_one_close_per_cycle`` fails a close less than D / 2 after the one
       before.
     - Top-level test ``sync_negative_step`` (steps back by 75 ns, 115 ns,
       1 us and 20 us and forward by 85 ns, 125 ns, 20 us and 48 us, one
       close per master cycle, ``SYNC_COLLECTION`` read 1 us after every
       close). Assertion ``a_one_close_per_cycle`` in every top-level test.
   * - R6-3
     - The specification gave no latency for a new ``INCREMENT_NS``.
       ``time_increment`` saw the old increment in use for three core cycles
       after the first time read that followed the write response.
     - medium
     - None in the RTL. The cycle from which the new increment is added is
       stated under Time in the register map.
     - Top-level test ``time_increment``, with time reads in each of the
       cycles w to w + 13 of an ``INCREMENT_NS`` write.
   * - R7-1
     - Eleven tests of TT dispatch across commits were listed as ending
       without the common counter comparison. Ten of them run it through the
       dispatch test's end, but ``reconfig_refusals`` did not run it,
       ``cycle_timing`` and ``reconfig_races`` left rows of streams they write
       unread, the schedule tests accepted a buffer refusal of any frame (TT
       frames included), and every test that enabled synchronization left
       the synchronization counters unread. A frame counted in the wrong
       epoch, a refused TT frame or a close counted twice could pass.
     - medium
     - None in the RTL. ``reconfig_refusals`` ends with the comparison, its
       model following the starts, stops, time sets and activation of the
       base schedule. The tests read the row of every stream they write,
       buffer refusals are accepted only for the best-effort pairs that the
       share rule can refuse, and the synchronization counters are compared
       with the synchronization model in every test that enables it.
     - Top-level tests ``reconfig_refusals``, ``cycle_timing``,
       ``reconfig_races``, ``reconfig_jumbo_commit``, ``schedule_start``,
       the eight synchronization tests that follow the closes,
       ``tt_late_full_empty``, ``reconfig_corners``, ``sync_settings`` and
       ``servo_step_schedule``.
   * - R7-2
     - Counters start at zero after a core reset, and a carry into bit 32
       takes about 0.9 s of traffic, so a fault in the carry into the high
       words of the statistics counters or of continuous time, or in the copy
       behind ``CNT_*_HI``, passed every test. The specification also left
       open which copy a high word read after a new ``CNT_SELECT`` returns.
     - medium
     - None in the RTL. The testbench loads counter rows and continuous time
       just below a carry through the behavioral RAM and register models, and
       the model starts from the same values. The register map states that
       both words of a counter come from the last copy.
     - Top-level test ``counter_carry``. Three faults planted by hand and
       removed again (no carry into a counter's high word, no carry into
       continuous time, ``TIME_CONT_HI`` read live) each made it fail.
   * - R7-3
     - The reference model let an empty table give no gap limit, where the
       specification gives the cycle length less 128 ns, and no test offered
       a lower-class frame near that limit.
     - medium
     - The model takes the limit from the specification. The RTL already
       followed it.
     - Top-level test ``tt_empty_gap`` (stored lengths 7,303 and 7,304 bytes
       in a 6,000 ns cycle).
   * - R7-4
     - No layout covered the dispatch table at its production size of 1,024
       entries, one of the requirements' figures, because ``hg_egress_lane``
       was laid out at 64 entries only.
     - medium
     - ``hg_egress_lane`` is laid out at production size. Its detailed
       routing needs the machine to itself.
     - ``make pnr-unit UNIT=hg_egress_lane``: every net routed, no router
       DRC violation, setup +17.8 ps at the slow corner and hold +17.8 ps at
       the fast corner.
   * - R7-5
     - A mark below D (synchronization enabled, or a time set taking effect,
       less than D after time 0) put the first close L after the mark and
       every later close L after that, off the c x L + D grid until the next
       restart. With masters aligned to the switch, each cycle's frames then
       reached the collection after their own, failed the ``CYCLE`` check
       once integrating, and the unit fell back to coldstart over and over.
     - high
     - A mark below D takes D itself as its first close, collection 0, so
       every close lies on the grid (Integration cycles). Cover point
       ``hg_sync_cycles.c_mark_below_delay``.
     - Top-level test ``sync_mark_below_delay``.
   * - R7-6
     - While the schedule ran, a step, a set or a cycle length change left
       the table walker idle until the position was valid again, and the
       guard was then open. An RC or BE frame committed in that time was
       guarded against no entry, so an entry due up to about 7.4 us after the
       position became valid could find the transmitter busy, start late and
       be counted as ``LATE_LAUNCH``, and a TT sync frame was cut.
     - high
     - While the schedule runs, the dispatcher commits no lower-class frame
       from the core cycle after the position becomes invalid until the seek
       has ended. The hold is a register set from the time bus, continued by
       the walker's seek state. The seek does not pass over the entries
       within the activation margin as after a start, because only frames
       committed before the step can still delay them, and those were
       guarded against the old timeline. The wait, its bound and the entries
       that are guaranteed on time are stated under Steps, sets and cycle
       length changes. Dispatcher assertion ``a_no_commit_in_hold`` and cover
       point ``hg_dispatch.c_position_hold``.
     - Top-level test ``step_guard`` (a forward and a backward
       ``TIME_SET`` and a cycle length change, each 3 us before an entry on a
       port backlogged with 9,216-byte BE frames). ``servo_step_schedule``
       (a servo step under line-rate BE load).
   * - R7-7
     - The XGMII transmit pin register had no reset and took the error word
       only at the first transmit clock edge in reset, so until then the pins
       kept their last word, or random data at power-up. In simulation from a
       random initial state, a transmit reset synchronizer that started low
       gave the transmitters no falling edge, and they were cleared only at
       that first edge. With ``TEST_SEED=7`` ports 0 and 2 took random data
       at that edge, and every top-level test failed at 7.6 ns.
     - medium
     - The pin register is cleared to idle by the transmitter's asynchronous
       reset, so the pins carry idle from the assertion of ``rst_tx_ni`` to
       the third edge after its release. A frame cut by a transmit reset now
       ends in idle and not in an error character (Clocks, resets and
       initialization). A two-state simulation whose synchronizer starts low
       still clears the pins only at the first edge, as specified there.
     - Every top-level test checks idle on every lane while the power-up
       transmit reset is held. ``reset_tx`` and ``reset_tx_last_beat`` check
       it from 1 ps after each assertion. ``forwarding``, ``registers``,
       ``sync_checks`` and ``tt_guard`` pass with ``TEST_SEED`` 2, 3, 5, 7
       and 9.
   * - R7-8
     - The deficit round robin check of ``class_order`` added up every visit
       from the first one after both queues had sent, as if both queues
       stayed backlogged from then on. With ``TEST_SEED`` 2, 3 and 7 a queue
       ran empty in an early visit and lost its deficit, as specified, and
       every later visit of that queue failed the check.
     - medium
     - None in the RTL. A visit whose frames or next frame were not surely
       queued when they were chosen is held to the upper bound only, and the
       count of its queue starts again after it. The check still fails
       mutant M45 and a deficit that is not carried across turns.
     - Top-level test ``class_order`` with ``TEST_SEED`` 1, 2, 3, 5, 7 and 9.
   * - R7-9
     - The register file held an arm bit of ``ECC_INJECT`` as a level until
       the unit reported its injection, and each unit armed itself again
       from that level in the cycles after it had injected. Writes that
       followed within about three core cycles were corrupted too, so one
       injection into the buffer data corrupted two consecutive beats of a
       frame and one into the queue links two or three links of a backlog,
       and ``ECC_CORR_COUNT`` read 2 or 3.
     - medium
     - The register file sends each unit a one-cycle arm pulse and keeps the
       level for the read-back. Each unit holds its own arm until its next
       write, and a new pulse in the cycle of that write arms it again.
     - Top-level test ``register_access`` (one injection into the buffer data
       under a unicast frame, one into the queue links under a BE backlog,
       each logged exactly once).
   * - R7-10
     - ``hg_egress_lane`` synthesized alone missed setup at the slow corner by
       31.1 ps on a path from ``qhead_i`` through the lower-class selection
       to ``fetch_o``, timed with the budget of 20 % of the period at each
       port. In the whole design the same logic lies between the head flops
       of the queue manager and its pop inputs (``deq_valid_o``,
       ``deq_queue_o``), a path through two units.
     - medium
     - The lower-class selection takes the queue heads through a register. A
       popped head is cleared in that register in the cycle in which the
       queue manager hides it, so the frame is not offered again, and deficit
       round robin holds its turn and deficit for three cycles after a pop,
       one more than before. A frame that reaches an empty queue is chosen
       one core cycle later, and no figure of the specification changes.
       Assertion ``a_head_current`` checks that every valid head in the
       register equals the queue manager's.
     - ``make synth-unit UNIT=hg_egress_lane``: setup +125.6 ps at the slow
       corner, on a path from the gap limit register through the gap drop
       check to ``fetch_o``. Top-level tests ``class_order`` (``TEST_SEED``
       1, 2, 3, 5, 7 and 9, and mutant M45 still fails it),
       ``throughput_random``, ``throughput_mix`` and ``buffer_exhaustion``
       (transmit gap while backlogged), ``line_rate_64``, ``line_rate_69``,
       ``forwarding``, ``tt_guard``, ``tt_accuracy``, ``tt_gap_drop``,
       ``tt_empty_gap`` and ``step_guard``, and the dispatch unit testbench
       in both configurations.
   * - R7-11
     - A step back by more than the current time left synchronized time just
       below 2^64, and the next close point of the synchronization unit could
       then lie past 2^64. Its 64-bit sum wrapped to a small value that the
       time had already passed, so the unit closed again every few core
       cycles until the time itself wrapped. When the time ran past 2^64 - 1,
       the cluster cycle position went on counting from the old timeline and
       no longer matched t mod L unless L divides 2^64, and the close points
       stayed near 2^64. The specification did not say what time below 0 is.
     - medium
     - Synchronized time is specified modulo 2^64 (Steps). The time base
       handles its own wrap past 2^64 - 1 as a step, so the cycle position
       restarts at cycle 0 and the synchronization unit places its closes
       again. A close point at or past 2^64 is flagged and never reached.
     - Top-level tests ``sync_step_below_zero`` (a coldstart step back by
       75 us from 30 us and the wrap 45 us later) and ``tt_time_wrap`` (TT
       frames on time across a ``TIME_SET`` below 2^64 and the wrap),
       ``sync_step_back_delay`` for steps back by D or more.
   * - R7-12
     - A start character on lane 4 that cut a frame begun on lane 0 ended
       that frame with ``CODE``, but in the next cycle the receiver found the
       same character in the upper half of the previous word that it keeps
       for lane 4, and opened a frame at it. A whole frame that followed the
       start was received and forwarded, and a start in the data was counted
       as ``RX_DROPPED``. In the other three lane pairings the bytes after the
       start were ignored.
     - medium
     - The kept control bit of lane 4 is cleared when lane 4 ended a frame
       begun on lane 0, so the receiver looks for a start only after the
       character that ended the frame. The decode reuses the first
       terminating character found in the word and only feeds that register,
       so the receive pipeline, the stamp and the FIFO writes are unchanged.
       The specification states that the start character that ends a frame
       does not start another one (XGMII receive).
     - Top-level tests ``mac_start_in_frame`` (every port, cuts in place of
       byte 64, 60 and 8 and of the terminate in all four lane pairings, and
       starts in the data and in the FCS), ``mac_errors``, ``forwarding``,
       ``line_rate_64``, ``line_rate_69`` and ``sync_checks``.
   * - R7-13
     - The layout of ``hg_buffer_manager`` at 512 cells missed setup at the
       slow corner by 252.3 ps after clock tree synthesis. The path ran from
       the share configuration through the 81-way select of the looked-up
       port and class and the compares of its counts into the admission
       result, and the same select from the lookup register missed by
       98.4 ps. Synthesized alone at production size the unit had +37.1 ps.
       Timing of the same layout also showed the read arbiter from
       ``data_rd_valid_i`` to the data RAM read address at -111 ps.
     - medium
     - Every port and class keeps registered flags, beside its counters,
       that tell whether its reserved and shared counts, as they stand and
       with one more cell, are below its share. The lookup selects only the
       entry's four flags. The flags are computed from the count before a
       return and the share of the previous cycle, so a share write reaches
       admission one cycle later and a return one cycle later than before.
       The specification binds neither cycle, and a return seen late can
       only refuse a cell, never grant one. The round robin arbiter
       (``hg_buffer_arbiter``, also used by the queue manager) picks through
       OR trees with the same grants, and the read port takes the granted
       handle and address through the one-hot grant.
     - Assertion ``a_entry_flags`` (the flags against a direct compare in
       every cycle), unit test ``unit-buffer``, ``make formal-buffer-bmc``,
       top-level tests ``admission_limits``, ``buffer_exhaustion``,
       ``forwarding``, ``register_access``, ``ecc_multicast``, ``queue_ecc``,
       ``queue_ecc_multicast`` and ``queue_ecc_double_fault``.
       ``make synth-unit UNIT=hg_buffer_manager``: +125.3 ps of setup slack
       at the slow corner, at the return split, with +1,123 ps at the
       admission result.
   * - R7-14
     - The BE bucket of the bank that was not active refilled at its own
       rate, so a commit or a change of ``ACTIVE_BANK`` could hand a port
       that had used up its bucket a full one, up to the other bank's burst.
       The specification did not say whether the bucket of the other bank
       refills, nor what a ``BE_BURST`` or ``BE_RATE`` write does to a bucket
       that is partly used.
     - medium
     - The rate limiter registers the active bank and gives the buckets of
       the other bank a rate of 0 at its configuration register, so they
       keep their level and are still cut to a lowered burst. The gate sits
       in the operand inversion of the threshold subtraction, so the bucket
       update and the query paths are unchanged. The specification states
       both rules (Admission).
     - Top-level test ``be_bucket_rules`` (an emptied bucket left 100 us in
       the other bank, a burst lowered in the active and in the other bank,
       a burst raised and the rate changed on a part-used bucket),
       ``policing_edges``, ``admission_limits``, ``be_rate`` and the policer
       unit testbench in both configurations.
   * - R7-15
     - ``IRQ_STATUS.TBL_DONE`` of a ``STREAM_WRITE`` performed in cycle s read
       set from s + 5, one cycle after the command completed in s + 3 and
       ``TBL_STATUS.BUSY`` read 0, because the table command block registered
       its done pulse before the interrupt status registered it again.
       ``TBL_DONE`` and ``WRITE_REFUSED`` of a ``STREAM_WRITE`` refused as
       ``LOCKED`` were likewise set one cycle after its status code, and one
       cycle later than the refusal of a ``BE_RATE`` write.
     - medium
     - The table command block drives done from the response that completes
       the command, and done and refused from the lock check at the start,
       without a register. The interrupt status is then set in the cycle in
       which ``TBL_STATUS`` takes the new code and ``BUSY`` falls. The added
       logic is one gate on a response flag that comes from a flop of the
       insertion unit and on the start decode that already sets the code.
       Assertion ``a_table_done_idle`` checks that busy is low after done.
     - Top-level tests ``irq_ecc_logs`` (its ``TBL_DONE`` part, read set from
       s + 4, and the six clear races), ``register_access``, ``registers``,
       ``counter_snapshot`` and ``stream_update``, and the reconfiguration
       unit testbench (``bank_write`` counts one refusal per locked write).
       ``table_status_cycles`` first reads ``TBL_DONE``, ``WRITE_REFUSED``
       and the code of a ``LOCKED`` write in s + 1, and ``TBL_DONE`` of a
       performed ``STREAM_WRITE`` in s + 4 with the fall of ``BUSY``.
       ``make synth-unit UNIT=hg_mgmt``: setup +475.8 ps at the slow corner
       and hold +11.3 ps at the fast corner after pre-placement buffering,
       with +891.8 ps on the worst path into ``TBL_DONE``.
   * - R7-16
     - In state ``SERVE_SEND`` the slot service offered its TT frame only
       while ``commit_ready_i`` was high, so an offer that the egress port
       had not yet taken was withdrawn when that input fell. The slot outcome
       proof, with ``commit_ready_i`` free, found the withdrawal at step 9
       from reset, and ``a_fetch_held`` had been left out of it. In the
       dispatcher the input is the projection's resolve ready, which falls
       only at a commit, and lower classes cannot commit while
       ``fetch_hold_o`` is asserted, so no run or proof had shown the
       withdrawal there. The egress port samples a fetch only in the cycle it
       accepts one. A withdrawn frame would therefore have been taken later
       with the same launch time, never lost or sent twice, but it could have
       left late.
     - medium
     - A registered flag keeps the offer asserted from the first cycle in
       which it is made until the egress port takes it. The frame, launch
       time and outcome fields come from registers that change only while
       the service waits for a slot answer, so the offer also stays
       unchanged. The resolve still enters the projection when the frame is
       taken, and ``a_settled`` of the projection fires if a resolve ever
       arrives before the projection has settled.
     - ``make formal-outcome-prove`` with ``a_fetch_held`` (k-induction,
       depth 6, which fails at ``a_fetch_held`` on the former RTL),
       ``formal-outcome-cover``, ``formal-overlap-prove``,
       ``formal-overlap-bmc`` and ``formal-overlap-invariants`` (the
       dispatcher's assertions with ``a_fetch_held`` and ``a_settled``,
       bounded, depth 20). Top-level tests ``tt_guard``, ``tt_accuracy``,
       ``step_guard``, ``sync_late_launch``, ``tt_late_full_empty`` and
       ``forwarding``, and the dispatch unit testbench in both
       configurations.
   * - R7-17
     - A frame that an idle or start character cut four bytes or fewer after
       its SFD was counted as ``CODE`` with 1 byte, and one that a terminate
       ended there as ``RUNT`` with 1 byte, because the end word of the
       receiver carries 1 to 8 bytes. The specification gave no length for
       a frame that holds nothing but FCS bytes.
     - medium
     - The receive word has an ``empty`` flag, which the receiver sets on the
       end word of such a frame for a start on either lane and for every end
       character. The ingress input takes that word as zero bytes, so the
       frame is stored and counted with a length of 0 under its status and
       dropped by admission. The flag widens the receive FIFO from 89 to 90
       bits, which still fits its two columns of 46-bit register files. The
       specification states the rule (XGMII receive).
     - Assertions ``a_empty_single_word`` in the receiver and in the ingress
       input, unit testbench ``unit-mac`` (0 to 20 and 56 to 80 bytes after
       the SFD on lanes 0 and 4, cut by idle and by start and ended by
       terminate, and the old end word fails it for 0 to 4 bytes), top-level
       tests ``mac_errors``, ``mac_start_in_frame``, ``forwarding``,
       ``line_rate_64``, ``counter_carry`` and ``counter_snapshot``. None of
       these top-level tests sends a frame that ends within its FCS. A copy
       of ``mac_start_in_frame`` outside the repository, with ten such frames
       per port (0 to 4 bytes, lanes 0 and 4, cut by idle and by start) and a
       model that gives them no bytes, passed its counter checks, and with
       the old receiver every port's ``CODE`` row held 10 bytes too many.
   * - R7-18
     - After every pop the lower-class selector sees the queue's head as
       invalid for three cycles while the next link word is fetched. The
       turn and the deficit were held in that window only for BE1 and BE0,
       so a strict-priority queue fetching its next head looked empty. While
       BE2 held the port, the round robin passed its turn and added quanta
       in those windows until each head fitted its deficit, and once BE2 was
       empty the first BE0 turn sent a 301-byte frame on a 300-byte quantum
       (``class_wait_drr``). A gap drop
       is not followed by the projection's settling time, so two cycles
       after a BE3 head was dropped a BE0 frame could be committed ahead of
       the next BE3 frame.
     - medium
     - The selector counts the fetch window of every queue. A strict-priority
       queue in its window holds back every class below it, and the round
       robin keeps its turn and deficit while any strict-priority queue is
       in its window. A round robin commit is charged even when it falls in
       the queue's own window, which a push to a queue emptied by a drop can
       cause. Lower classes now wait up to three cycles after the last
       frame of a strict-priority queue has left.
     - Assertion ``a_drr_not_past_fetch``, top-level tests
       ``class_wait_drr`` (the exact round robin order), ``class_order``,
       ``throughput_mix``, ``forwarding`` and ``tt_guard``, and the dispatch
       unit testbench in both configurations, whose strict order check fails
       ``gap_drop`` without the fix. ``make formal-overlap-prove``,
       ``formal-overlap-bmc`` and ``formal-overlap-invariants`` pass.
   * - R7-19
     - The specification had every port handle the first transfer once the
       core is ready. A frame on every port after a core reset, with its
       start character sampled at the first receive edge after the first bus
       transfer, was counted as ``RX_DROPPED`` on 6 of 8 ports whenever that
       edge came up to about 4.4 ns after the transfer. The ready state
       reaches each receive domain through a two-stage synchronizer, and the
       receiver decides on a lane-0 start one edge after sampling it.
     - high
     - None in the RTL. Sending the ready state ahead of ``STATUS.READY``
       would lengthen initialization by a number of core cycles that depends
       on the ratio of the clocks. The specification states the bound in
       receive edges after the core edge at which ``STATUS.READY`` is set,
       for starts on lane 0 and lane 4 (Clocks, resets and initialization).
     - Unit testbench ``unit-mac`` (configuration ``ready``, 400 frames on
       lanes 0 and 4 from two edges before to four edges after the ready
       edge, receive clock 200 ppm slow, nominal and 200 ppm fast). It
       checks the zero-delay outcome at every edge and fails when the ready
       synchronizer has three stages. Top-level test ``reset_first_access``
       (frames on both sides of every edge of the rule on every port, after
       core and receive resets).
   * - R7-20
     - The same sentence had a frame handled normally from the first cycle
       after a receive reset. The receiver leaves reset two edges after
       ``rst_rx_ni`` is released, and its receive FIFO takes the link
       handshake with the core side before it takes words. A lane-0 frame
       sampled at edge 1 or 2 after the release was lost without a count,
       and one sampled at edges 3 to 6 was counted as ``RX_DROPPED``. No
       top-level test starts a frame in those edges.
     - high
     - None in the RTL, because the handshake is what keeps a FIFO from
       taking words while the other side is in reset. The specification
       states the edges for starts on lane 0 and lane 4 (Clocks, resets and
       initialization).
     - Unit testbench ``unit-mac`` (configuration ``ready``, 400 frames on
       lanes 0 and 4 at edges 1 to 13 after the release of receive resets of
       one to eight cycles, receive clock 200 ppm slow, nominal and 200 ppm
       fast).
   * - R7-21
     - Each port's ``RX_DROPPED`` drops were held in an 8-bit count until all
       three counter sweeps had ended, which takes 4,096 core cycles for the
       stream block. The receiver drops a frame at its start word and looks
       for its end only from the next word, so a start with a bad SFD and a
       terminate in every two words gives a drop every two receive words,
       about 560 during the sweep. The count wrapped after 255 and
       ``a_rx_pending_no_overflow`` fired.
     - medium
     - The count is sized for the longest initialization of the
       specification, 8,400 core cycles, with the receive clock 200 ppm
       fast. That is under 2,290 receive words, so at most 1,150 drops are
       held, and the count has 11 bits. The queue discard count is sized
       from the buffer instead of the time it is held. A port's queues
       never hold more frames than there are cells (8,192), and the cells
       of a discarded frame come back only with a core reset, so a port
       discards at most 8,192 frames between core resets. That count has
       15 bits, down from 20, and its assertion still checks the top bit.
     - Assertions ``a_rx_pending_no_overflow`` and
       ``a_discard_pending_no_overflow``, unit testbench ``unit-counters``
       (a drop every two receive words through the whole sweep at 4,096 and
       at 8,192 streams, with up to 556 and 1,113 drops held, each port's
       ``RX_DROPPED`` read back exactly, and a discard of 8,192 frames on
       every port), whose production configuration fires
       ``a_rx_pending_no_overflow`` with the 8-bit count. Top-level tests
       ``reset_core``, ``reset_rx``, ``counter_carry``,
       ``counter_snapshot``, ``mac_errors``, ``registers`` and
       ``register_access`` pass, and ``rx_dropped_init`` drops about 1,100
       frames per port through the sweep, which the 8-bit count missed by
       512 on every port. ``make synth-unit UNIT=hg_mgmt`` gives 65,013 cells and
       37,301 um2, with +486.0 ps of setup and +11.3 ps of hold.
   * - R7-22
     - The whole design missed setup at the slow corner by 147.7 ps (total
       -123.9 ns), on paths from the round robin turn of the lower-class
       selection through the deficit compare, the pick and the commit to
       ``deq_valid_o``, then through the pop and the link read of the queue
       manager to the write enable of the link RAM macro (arrival
       1,836.7 ps, required 1,689.0 ps). Each unit met the 20 % port budget
       alone, but the path crossed from the egress lane into the queue
       manager without a register.
     - medium
     - The pop (``deq_valid_o``, ``deq_queue_o``) leaves the lower-class
       selection from flops, one cycle after the commit or gap drop that
       takes the head. The head register hides the taken head after the
       take and again after the pop, while the queue manager still shows
       it, and the queue counts as fetching in the cycle of its pop and for
       the three cycles after it. A strict-priority queue therefore holds
       back the classes below it for four cycles after a take instead of
       three, and the round robin holds its turn and deficit as long. The
       next frame of the same queue is offered one cycle later than before.
       The pop inputs of the queue manager now come from flops, so no
       register was added there.
     - Assertions ``a_deq_is_taken``, ``a_deq_takes_offer``,
       ``a_no_pop_before_update`` and ``a_pop_shown`` on the cycle of the
       pop, and ``a_drr_not_past_fetch`` on the longer window, checked in
       the dispatch unit testbench (both configurations), in the top-level
       tests below and to 20 cycles in ``formal-overlap-invariants``.
       ``formal-overlap-prove``, ``-bmc``, ``-narrow`` and ``-cover`` pass.
       Top-level tests ``class_wait_drr``, ``class_order`` (``TEST_SEED``
       1, 2, 3, 5, 7 and 9, and mutant M45 still fails it),
       ``throughput_mix``, ``throughput_random``, ``line_rate_64``,
       ``forwarding``, ``tt_guard``, ``tt_accuracy`` and
       ``buffer_exhaustion``. ``make synth-unit UNIT=hg_egress_lane``: setup
       +174.9 ps and hold +2.2 ps at the slow corner, setup +769.9 ps at the
       fast corner. Neither the whole design nor the queue manager was
       synthesized again.
   * - R7-23
     - A host frame took the time at which the ingress port accepted its
       start word, not the time of the edge that sampled its first beat. The
       host port loads the first beat into its output register whenever that
       register is free, and the ingress port holds a start word back while
       the frame before it is being closed, while its sync slots are full
       and while its frame queue is full, so every cycle of such a hold made
       the arrival one core cycle later. Sync frames sent back to back from
       the host left with a ``correction`` field showing an arrival up to
       15.4 ns (9 core cycles) late, ``ARRIVAL`` of port 8 read one core cycle
       late after back-to-back ordinary frames, and a host frame near a
       cluster cycle boundary could take the wrong epoch.
     - high
     - The host port takes the low 32 bits of synchronized and continuous
       time from the time bus in the cycle after the handshake of a first
       beat, which is when the bus shows the time of that edge, and passes
       them to the ingress port with the start word. The conversion counts
       the frame's age from this stamp, so a start word that is held keeps
       its arrival time, and the host input still takes one beat per core
       cycle. When a step falls between the first beat and the conversion,
       the age is taken in continuous time instead, which places the arrival
       in the new timeline as for a receive stamp and can leave it 1 ns off.
     - Assertions ``a_stamp_at_handshake``, ``a_stamp_is_handshake_time``
       and ``a_stamp_kept`` in the host port. Top-level test
       ``host_arrival_stamps``, in which the worst arrival error of host sync
       frames sent back to back is -0.96 ns (15.04 ns without the fix) and
       that of ``ARRIVAL`` of port 8 after ordinary frames -0.91 ns (8.17 ns
       without it). ``policing_edges`` and ``policing_wrap_short_cut``, which
       check the exact host arrival, ``host_min_size``, ``host_tkeep``,
       ``sync_residence`` and ``line_rate_64`` pass.
   * - R7-24
     - After a time set the time base works out the cycle position again for
       up to 80 core cycles, and the stamp conversion took the cycle number,
       the ns within the cycle and the cycle length from the time bus whether
       ``cycle_valid`` was set or not. With the time set to 1,010 ns into a
       10,000 ns cycle, TT frames that started 6 to 86 ns later were judged
       at cycle 0 and 31 to 111 ns, where their true position was cycle 64 at
       about 1,100 ns, and 5 of 16 were dropped as ``TT_WINDOW`` against a
       window of 1,000 to 2,000 ns. The admission cycle stored with the frame
       and the epoch bank come from the same fields, and they are just as
       invalid after a step and after a change of ``CYCLE_LEN``.
     - high
     - Every ingress port, the host's included, holds a start word back
       while ``cycle_valid`` is clear, so the conversion, the TT window
       check, the admission cycle and the bank only see a valid position.
       The hold lasts at most 80 core cycles, about 22 receive words of the
       64 that a receive FIFO holds, and the host input is held back through
       ``tready``.
     - Assertion ``a_cycle_fields_valid`` in the stamp conversion. Top-level
       test ``tt_admission_after_set``, in which 263 frames after 18 time
       sets, a step and a cycle length change are sent by the entries of
       their admission cycle and 48 are counted as ``TT_WINDOW`` (148 sent
       without the fix). ``tt_window_edges``, ``tt_window_wrap``,
       ``step_guard``, ``cycle_timing``, ``timestamps`` and
       ``arrival_rx_reset`` pass. ``make synth-unit UNIT=hg_ingress_port``:
       setup +285.2 ps and hold +2.2 ps at the slow corner after buffering.
   * - R7-25
     - Under ``HG_RAM_MACROS``, ``hg_ram_1r1w`` and ``hg_ram_2clk`` drove
       their read data straight from the register file macros, so every
       consumer that used a word after its read cycle relied on the macro
       holding its read data while ``ren_in`` was low. The PDK does not
       promise that. Its liberty views give the read port no function, and
       its own models set the read data to X at every read clock edge
       without a read. ``hg_async_fifo`` shows the RAM's read register as
       its output word while the consumer stalls, which covers the receive
       and transmit FIFOs of every MAC, and the ingress staging RAM does the
       same. With models that drive random data at such edges, the silicon
       build stopped on ``a_beat_stable`` of ``hg_ingress_port``
       (``line_rate_64`` and ``ecc_multicast``, at about 15 us) or
       ``a_sof_starts_frame`` of ``hg_buffer_write`` (``forwarding`` at
       15 us, ``tt_gap_drop`` at 137 us).
     - high
     - Each wrapper takes the word from the macros only in the cycle after
       a read and from a copy in flops after that, through one 2-to-1
       multiplexer behind the row and lane select. The multiplexer select
       is a copy of the read enable per 32 output bits. The output changes
       only after a read, and a read of the address being written returns
       the old word, exactly as in the flop build. Over ``hg_top`` this adds
       10,996 flops (10,631 bits of read data in 82 macro RAMs and 365
       select copies). The row, lane and tile selects load in every cycle,
       because they matter only in the cycle after a read. The register
       file models drive unknown read data after every read clock edge with
       ``ren_in`` low (X in Icarus Verilog, random data in Verilator).
     - ``make test-macros``, whose four tests fail with the earlier
       wrappers and these models and pass with the fix. Assertion ``a_rd_data_held`` in
       both wrappers. In the flop build, top-level tests ``forwarding``,
       ``line_rate_64``, ``ecc_multicast``, ``reset_rx`` and
       ``tx_underrun`` and unit testbenches ``unit-mac`` and
       ``unit-buffer`` pass. ``make synth-unit UNIT=hg_mac`` gives 9,756
       cells and 2,039 um2, with +989.1 ps of setup (the tile select of the
       receive FIFO RAM to ``rx_word_o``) and -25.5 ps of hold at output
       ports driven straight from a flop. ``make synth-unit UNIT=hg_policer``
       gives 35,733 cells and 13,632 um2, with +68.0 ps of setup on a path
       from ``eof_valid_i`` to ``eof_ready_o`` that reaches no RAM, +279.1 ps
       on the read-modify-write of the RC state RAM and +21.1 ps of hold.
       The whole design was not synthesized again.
   * - R7-26
     - A single-bit error in copy B of a cell link was logged once for each
       walk of its cell that was in flight when the first walk found it, and
       the cell was written back as many times. The copies of a multicast
       frame walk the same cell within a few cycles, one read per cycle, and
       new link reads are blocked only from the cycle after the first failing
       read is decoded, so up to three more walks read the word before its
       repair. A multicast frame to three MAC ports and the host gave
       ``ECC_CORR_COUNT`` 4 for copy B. A double-bit error in copy B was
       counted in the same way.
     - medium
     - A failing read of a cell and copy whose failure is already in the
       repair queue or the repair engine is marked as a duplicate. It is
       queued, so its read is answered after the repair with the corrected
       link, but it is neither reported nor written back. An uncorrectable
       duplicate is answered from a read of the rewritten word that reports
       nothing. Assertion ``a_one_repair_per_error`` fails a repair write
       while another repair of the same cell is queued, and
       ``a_queue_valid`` ties the valid bits of the repair queue to its
       count.
     - Unit testbench ``unit-buffer`` (walks of one cell from five ports,
       three requested in the same cycle, with a single-bit error in copy B,
       a double-bit error in copy B over a single-bit error in copy A, and a
       single-bit error in copy A found by a later pop, each reported and
       written back once), which counts four reports and four repair writes
       of the copy B errors without the fix. Top-level tests
       ``ecc_link_b_multicast``, ``ecc_multicast``, ``queue_ecc``,
       ``queue_ecc_multicast``, ``irq_ecc_logs``, ``multicast_all``,
       ``forwarding`` and ``buffer_exhaustion``. ``formal-buffer-bmc``
       passes to depth 32, and ``formal-buffer-cover`` reaches its five
       covers. Mutants M02 and M04 are still killed by ``unit-buffer``.
       ``make synth-unit UNIT=hg_buffer_manager``: setup +215.7 ps at the
       slow corner and hold +1.9 ps at the fast corner.
   * - R7-27
     - A start of the schedule with a cluster cycle of 1,200 to 7,000 ns and
       one TT entry stopped the simulation 60 to 120 ns later on the table
       walker assertion ``a_next_time_steady``. The seek after a start passes
       over the entries within the activation margin, so with a short cycle
       the first entry handled lay three or more cycles ahead. The launch time
       arithmetic covers one cycle behind to two ahead and gave an entry
       farther ahead the guard time now plus 2^30 ns, which grew with every
       evaluation, so the walker moved the held time every few cycles. Each
       move restarted the settling of the guard limit, and no lower-class
       frame was committed until the entry came within two cycles. An entry
       more than 2^30 ns ahead, which a cycle close to the longest of
       2^30 - 1 ns can give, moved its held time in the same way.
     - medium
     - An entry more than two cycles ahead is taken as two cycles ahead at
       its own offset and is never due. Its guard time lies whole cycles
       before its entry time and moves only at a cycle start, at least 512 ns
       apart. A clamped time held fixed while the entry is far ahead was not
       used, because it is not sound once the guard settles on it. The
       projection can place a lower-class frame behind three queued frames
       and 800 ns of backlog, so at a 512 ns cycle a frame committed against
       the clamp can end more than 2 us after its commit, while the entry can
       be little more than two cycles (1,024 ns) away when its own time takes
       over. Entry times more than 2^29 ns ahead are cut to the first
       multiple of 2^29 ns of continuous time more than 2^29 ns ahead, which
       holds still for 2^29 ns. The change adds one mux input and a 30-bit subtraction beside
       the existing adds of the same stage, and the assertion is unchanged.
       New assertion ``a_far_ahead``. The guard rule is stated under Lower
       classes and the guard.
     - Dispatch unit testbench cases ``short_start`` (starts at cycles of 512,
       700, 1,200, 5,987 and 7,000 ns, in both configurations, and at up to
       1,200 ns lower-class frames required while the first entry is still
       three cycles away), ``short_step`` (a step, a time set and a cycle
       length change at 512 and 1,200 ns, in the seek after a start and
       while the schedule runs) and ``long_start`` (a cycle of 2^30 - 1,000
       ns with the first entry more than 2^30 ns ahead for 7.5 us). Each
       stops on ``a_next_time_steady`` without the fix. Top-level test
       ``schedule_start_short_cycle`` (eight starts at 1,200 to 7,000 ns with
       lower-class load, the first entry 2 to 11 cycles ahead) fails on
       ``a_next_time_steady`` without the fix and passes with it, with every
       TT frame within -3.75 to +0.25 ns of its entry. Top-level tests
       ``schedule_start``, ``tt_guard``, ``tt_accuracy``, ``tt_gap_drop``,
       ``step_guard``, ``tt_late_full_empty``, ``tt_empty_gap`` and
       ``cycle_timing`` pass. ``make formal-overlap-prove``, ``-bmc``,
       ``-narrow``, ``-invariants`` and ``-cover`` pass. ``make synth-unit
       UNIT=hg_egress_lane``: setup +168.8 ps and hold +2.2 ps at the slow
       corner, setup +805.4 ps at the fast corner, with no launch time path
       among the worst.
   * - R7-28
     - ``make lint`` and ``make elab`` did not define ``HG_RAM_MACROS``, so
       the macro branch of both RAM wrappers, the build that is laid out,
       had never passed Verilator ``-Wall``, slang or the Yosys checks.
       Verilator reported ``mem`` unused in both wrappers, and slang refused
       the tile address shift of every RAM no deeper than one macro (the
       ingress staging and per-frame FIFO RAMs) as a shift count overflow.
     - medium
     - ``make lint`` runs Verilator and slang, and ``make elab`` the Yosys
       checks, on the flop build and on the silicon build. Verilator and
       slang read the register file models, and Yosys reads the register
       files as black boxes, as synthesis does. ``mem`` stays at module
       level with a waiver, because testbenches and proofs reach it by
       hierarchical path, and a RAM of one tile row has its tile address
       tied to zero.
     - ``make lint`` and ``make elab`` pass on both builds.
   * - R7-29
     - The repair R7-24 lost frames. Every ingress port held a start word
       back while ``cycle_valid`` was clear, and the time base clears it for
       up to 80 core cycles after each step, set or ``CYCLE_LEN`` change and
       starts again with every further one. With ``SYNC_ENABLE`` 0, the
       schedule stopped and BE frames of 60 to 300 bytes with short gaps on
       every XGMII port, 300 ``TIME_SET_HI`` writes one every 2 core cycles
       (1,040 ns) or 37 writes 44 core cycles apart (2,755 ns) kept the
       position invalid throughout. The 64-word receive FIFOs filled, and
       each port of the two-port configuration counted one ``TRUNCATED`` and
       5 or 14 ``RX_DROPPED`` frames that never left. The production
       configuration lost frames in the same way, and the host input was
       held back through ``tready`` as well.
     - high
     - No start word waits for the position. The stamp conversion marks an
       arrival converted on an invalid position (``cycle_valid`` of the
       arrival clear), and ``hg_arrival_cycle`` works out its cycle fields
       once the position is valid, as the current position less the
       continuous time since the arrival, borrowing one cluster cycle per
       core cycle. The arrival is thus placed in the timeline of the latest
       step, set or length change, as with the hold. Where the ages in
       continuous and synchronized time agree within 1 ns, no step came
       between, and the synchronized age is taken, because the two times
       differ in their fraction of a ns and an arrival at a cycle start
       would otherwise fall 1 ns into the cycle before. Only two consumers wait
       for it, behind the receive FIFO and the per-frame queues. The end
       record of a TT frame (status OK and a hit on a valid TT record) waits
       in the ingress port, and the lookup waits only while the bank depends
       on the cycle, which needs a pending commit or a held ``since``. The
       epoch state gains ``since_held``, driven by the commit controller, and
       the bank rule compares ``since`` only while it is held, because
       outside a retire interval it trails the cycle number of the time bus,
       which means nothing while the position is invalid. The bank stored
       with a frame is the one sent with its lookup. The rules are stated
       under Steps, sets and cycle length changes and Epoch state. The
       placement was replaced under R7-32.
     - Assertions ``tt_position_valid`` in the policer (no window check or
       admission cycle on an unknown position), ``a_bank_position_valid`` in
       the lookup unit (a bank other than ``active`` only from a valid
       position), ``a_placed_only_open`` and ``a_placed_only_tt`` at the two
       consumers, ``a_placed_in_cycle`` and ``a_request_held`` in
       ``hg_arrival_cycle``, and ``a_commit_retire_held`` and
       ``a_commit_since_held`` in the commit controller, proved by
       ``make formal-reconfig-prove`` (``formal-reconfig-cover`` passes).
       Top-level tests ``time_set_burst`` and ``cycle_len_burst`` drive the
       failing case on every MAC port and the host port, with bursts back to
       back, 44 core cycles apart and 34 apart. Without the fix they lost 289
       of 1,479 and 283 of 1,465 frames (29 to 39 ``RX_DROPPED`` and 1 to 3
       ``TRUNCATED`` per MAC port), and with it 0 of 1,662 and 0 of 1,634.
       ``tt_admission_set_burst`` (12 rounds of ``TIME_SET_HI`` bursts under
       line-rate BE traffic, 630 TT frames from the links) sent 271 of the
       307 frames inside their windows without the fix, with 32
       ``TRUNCATED`` and 237 ``RX_DROPPED``, and sends all 307 with it, 323
       counted as ``TT_WINDOW`` and no receive error.
       ``tt_admission_set_burst_host`` sends all 32 host TT frames inside
       their windows and loses no link frame (317 ``RX_DROPPED`` without the
       fix), and ``bank_after_set`` checks 31 frames against the bank rules
       after a set and a ``CYCLE_LEN`` write within 16,384 ns of an
       activation. With the continuous age alone, ``policing_wrap_short_cut``
       counted its host TT frame at the wrap as ``TT_WINDOW``.
       ``tt_admission_after_set`` gives 263 frames sent by the entries of
       their admission cycle and 48 ``TT_WINDOW``, as with the hold, and in
       it 140 TT end records waited for their position (counted with a print
       added to a copy of the tree). ``make coverage`` runs every line of the
       lookup's wait and of ``hg_arrival_cycle`` but the branch for a zero
       cycle length and the default state. ``tt_admission_inside_burst``
       sends all 224 frames admitted inside bursts by the entries of their
       admission cycle, and ``tt_admission_inside_long_burst`` still loses
       frames (known issue). ``host_arrival_stamps``, ``tt_window_edges``,
       ``tt_window_wrap``, ``step_guard``, ``cycle_timing``, ``timestamps``,
       ``arrival_rx_reset``, ``reconfig_target``, ``reconfig_races``,
       ``schedule_start``, ``forwarding``, ``line_rate_64``,
       ``policing_edges`` and ``host_min_size`` pass. Unit testbenches
       ``unit-policer``, ``unit-reconfig`` (which checks ``since_held`` after
       an activation and after the retire interval), ``unit-mac``,
       ``unit-dispatch``, ``unit-buffer``, ``unit-classifier`` and
       ``unit-counters`` pass. ``make lint`` and ``make elab`` pass. The
       ingress port was not synthesized again.
   * - R7-30
     - The fix of R7-25 put a 2-to-1 multiplexer between the macro word and
       its copy in flops on the read data of every register file, and the
       copy was loaded from ``rd_data_o``, so both sat on the read path in
       the read cycle. The whole design (``make synth``) missed setup at the
       slow corner by 192.1 ps (total -882,182.6 ps), on a path from
       ``rdata_out`` of a TT slot RAM through that multiplexer and the slot
       read-modify-write into ``wdata_in`` of the same macro.
     - medium
     - Each tile row of macros takes its read clock from an ASAP7
       integrated clock gate (``ICGx1_ASAP7_75t_R``) enabled by the row's
       read enable, so a macro sees a read clock edge only when it reads
       and keeps its read data until its next read. The row, lane and tile
       selects load only on a read. The copy, its 10,996 flops and the
       multiplexer are removed, so only the row and lane selects lie between
       the macro pins and the output. The output still changes only after a read, and a
       read of the address being written still returns the old word. The
       simulations of the silicon build read a behavioral model of the gate,
       and the gate-level simulation reads the library's own model.
     - ``make synth`` with only this change: setup -23.9 ps at the slow
       corner (total -2,546.8 ps), 1,227,995 cells with 1,435 clock gates,
       on the RC policer's read-modify-write (R7-31), and no TT slot RAM
       path among the failing ones. ``make synth-unit UNIT=hg_policer``
       keeps its 32 clock gates, whose enables meet the clock gating checks
       by +708.9 ps of setup and +117.1 ps of hold. ``make pnr-unit`` passes
       ``hg_mac`` (4 gates), ``hg_reconfig`` (16) and ``hg_queue_manager``
       (10) with the gated trees built by clock tree synthesis.
       ``make test-macros`` passes its four tests with assertion
       ``a_rd_data_held`` in both wrappers, and ``make lint`` and
       ``make elab`` pass on both builds.
   * - R7-31
     - With the clock gates of R7-30 the whole design still missed setup by
       23.9 ps, on the read-modify-write of the RC policer's state RAM. The
       path ran from ``rdata_out`` of one row through the frame's
       fresh/held select, the 32-bit early compare, ``conform_o`` and
       ``rc_update`` into ``update_i``, which selected the write address and
       data and loaded the frame's copy, 133 loads that pre-placement
       buffering turned into a chain of ten buffers (about 440 ps).
     - medium
     - The early and behind compares and the next plus interval sum are
       evaluated on the RAM word and on the frame's copy apart, and the
       source is selected after the arithmetic. A frame update joins the
       frame's copy a cycle later through its own register, so the copy no
       longer loads on ``update_i``, and the override of a new frame is found
       from the frame and sweep addresses. The behaviour is unchanged cycle
       for cycle.
     - A miter of the old and new ``hg_rc_policer`` with flop RAMs at 2, 4
       and 16 streams, in the environment of ``hg_policer``, passed by
       k-induction outside the repository. ``make synth-unit
       UNIT=hg_policer``: +354.6 ps on the read-modify-write, against
       +211.2 ps before. ``make synth`` on the final sources does not
       confirm it: setup -111.5 ps on the same path, which synthesis of the
       whole design maps through two ripple carry chains, against -23.9 ps
       before this change and R7-29, so the path remains open. ``unit-policer``
       (20 cases), ``rc_policing``, ``policing_edges``,
       ``policing_wrap_short_cut``, ``admission_limits``, ``be_rate`` and
       ``forwarding`` pass, and mutants M24 and M25 are killed.
   * - R7-32
     - The placement of R7-29 still lost frames. A TT frame's end record, and
       while a commit was pending or ``since`` was held every frame's lookup,
       waited until the time base's position was valid again, and each
       further set, step or ``CYCLE_LEN`` write restarted the time base's
       division. With the schedule stopped, a 400,000 ns cycle, BE frames of
       60 to 300 bytes with 5-byte gaps on every link, and 53
       ``TIME_SET_HI`` writes 41 core cycles apart with a TT frame starting on
       port 3 320 ns after the first, port 3 counted one ``TRUNCATED`` and 13
       ``RX_DROPPED`` frames. With bank 0 running and a commit two cycles
       ahead, 36 writes 58 core cycles apart from 100 ns after the boundary
       lost 15 to 19 frames on every link. A lookup that waited past the
       retire interval also took the epoch of a later cycle.
     - high
     - A frame's position no longer comes from the time base after its
       conversion. A frame converted on an invalid position is placed from
       its own converted arrival time t and the cycle length L that the time
       base gives as the conversion ends, as floor(t / L) mod 2^32 and
       t mod L, which is the position the time base gives for the same time.
       ``hg_arrival_cycle`` releases every port's frames in start order and
       divides in three serial divider lanes of 66 core cycles each. The
       lookup and the end record take the released arrival, and neither waits
       for the time base. Each port now has three lookup request entries,
       which bound the frames between conversion and lookup, so every divided
       frame finds a free lane and is placed 66 core cycles after its
       conversion. The epoch is decided from the state of the placement
       cycle, well inside the 16,384 ns in which the state keeps the bank of
       every cycle. The host input may be held back while its frames are
       divided. R7-37 later shortened the division and resized the entries
       and lanes.
     - Assertions ``a_unplaced_balance``, ``a_head_in_lane``,
       ``a_lane_free_at_start``, ``a_result_only_busy``,
       ``a_released_placed`` and ``a_released_in_cycle`` in
       ``hg_arrival_cycle``. Top-level tests ``set_chain_tt_frame``,
       ``set_chain_tt_frame_fast`` (600 to 1,200 writes 2 core cycles apart),
       ``length_chain_tt_frame``, ``set_chain_commit`` and
       ``length_chain_commit`` failed before the fix (5 to 20 frames lost per
       port) and pass with it. ``recv_chain_min_gap``,
       ``recv_chain_cycle_len`` and ``recv_chain_end`` hold every link at the
       smallest gap with 64 to 68-byte frames through chains of 10.4 us of
       writes 2 core cycles apart, with a commit and a retire interval, 200 ppm
       fast receive clocks and host frames back to back. Before the fix every
       port counted one ``TRUNCATED`` and 139 to 156 ``RX_DROPPED``, and with
       it none, with every admitted TT frame sent by the entry of its
       admission cycle. ``tt_admission_inside_long_burst`` now passes and has
       left the known failures. A review of the placement then found R7-35.
   * - R7-33
     - The table walker took the shadow bank for any cycle before ``since``,
       also outside a retire interval, where ``since`` trails the cycle
       number by 2^30. After a set that moved the cycle number by 2^30 to
       3 x 2^30 (mod 2^32), the walker's cycle lay before ``since`` until
       ``since`` followed the new number, and its seek read the shadow bank's
       table. With three TT streams in bank 0, empty tables in bank 1 and no
       commit, a set 3 x 2^29 + 2 cycles ahead made the seek count the
       entries it passed over as ``TT_EMPTY``. With entries in the shadow
       bank, the walker would have handled that bank's entries instead.
     - high
     - The walker compares its cycle with ``since`` only while
       ``since_held`` is set, as the bank rule of Epoch state does.
     - Top-level tests ``walker_far_set`` (``TT_EMPTY`` 4 where 2 are
       expected before the fix) and ``walker_far_sets`` (three far sets in a
       row, then sets before and after the end of a retire interval, with
       each landing cycle's frame sent by the entry of the bank that the
       rules give), both failing before the fix and passing with it.
   * - R7-34
     - The restructure of R7-31 did not hold in the whole design. ``make
       synth`` missed setup by 111.5 ps (total -72,900.2 ps) from
       ``rdata_out`` of a row of the RC policer's state RAM through the row
       select and two ripple carry chains of the early and behind compares
       and the next plus interval sum into ``wdata_in`` of the same RAM, a
       path that ``hg_policer`` synthesized alone met by 409.1 ps.
     - medium
     - The state word is registered as it leaves the RAM, and the frame is
       judged from registers a cycle later, so every path from the RAM read
       data ends at that register. The write of the new state reaches the
       RAM a cycle after it is decided, from registers. Each stage keeps a
       copy of its frame's state word that follows every write to the
       stream, the sweep checks the word in flight in place of the RAM
       output, and its dirty flag still blocks a stale idle write.
       ``hg_policer`` gains a stage: a frame waits in s2 while its word
       lands and is judged in s3, so admission takes one more core cycle,
       with one frame per cycle as before.
     - ``make synth-unit UNIT=hg_policer``: every path from the RAM read
       data ends at the new register (worst +1,319.9 ps), the judged word to
       the write data register +685.3 ps, and no path from the read data to
       the write port. ``make synth`` on the final sources: no path from
       the state RAM fails, and the whole design misses setup by 94.0 ps on
       a path of the queue manager, listed as a known issue. ``unit-policer`` (20 cases in both
       configurations, seeds 1 to 9), and ``rc_stress`` and ``rc_pair`` of
       ``unit-policer``, a bench of the RC policer alone at 4 and 2 streams
       that checks every verdict against the states of a stream that the RC
       rule allows, under random reads, updates and sweeps. Each of five
       hazard covers removed in a copy (the write in flight, the override of
       the RAM word, the write decided in the read cycle, its handover and
       the sweep bypass) and the dirty check at the sweep write make both
       configurations fail. ``rc_policing``,
       ``policing_edges``, ``policing_wrap_short_cut``, ``be_rate``,
       ``be_bucket_rules``, ``admission_limits``, ``forwarding`` and
       ``tt_accuracy`` pass, and mutants M24 and M25 are killed.
   * - R7-35
     - With the placement of R7-32, a review found that the sync unit of an
       ingress port kept the fields of a sync frame in one of two slots from
       its parse to its end record, which now waits for the placement, about
       86 core cycles, and the port held every start word while both slots
       were taken. Back-to-back 64-byte frames with EtherType 0x88B5 on a
       link (one every 64 ns) through a chain of time sets then lost frames
       at the receive FIFO. The review also found two assertions of the sync
       unit that truncated the fill level before comparing it, and a
       placement queue and waiting FIFO that no frame could reach.
     - high
     - Four sync slots, which leave about 60 core cycles per frame for the
       lookup and buffer waits at one 64-byte frame every 36.8 core cycles.
       The assertions compare the full fill level. The placement has one
       divider lane per lookup request entry and a queue of that depth, and
       asserts that every conversion that needs a lane finds one, so a frame
       is placed 66 core cycles after its conversion. Frames shorter than 64
       bytes were still placed at three per 78 core cycles, which R7-37
       mends.
     - Top-level tests ``sync_frames_chain`` (every link sends 64-byte
       sync-type frames at the smallest gap through two chains of 3,000
       sets, 2 core cycles apart) and ``sync_frames_chain_mix`` (a random
       mix of sync-type and BE frames). With two slots, 505 frames were
       counted as ``TRUNCATED`` or ``RX_DROPPED``, and with four, none.
       ``runt_chain_probe`` sends runts at the smallest gap through a chain
       and passes since R7-37.
   * - R7-36
     - An egress port checked the transmit observation for validity in the
       cycle in which it accepted a frame with a launch time, but converted
       the launch time with the observation of the next cycle. A time set
       that took effect in that cycle left the observation invalid
       (assertion ``a_obs_valid`` of ``hg_launch_to_tx``), so a lower-class
       sync frame accepted just before a set of a chain got its launch count
       from an invalid observation. ``sync_frames_chain`` showed it on seeds
       1 to 3.
     - high
     - The observation is registered with the launch time in the accept
       cycle and converted from there.
     - ``sync_frames_chain`` and ``sync_frames_chain_mix``, which fired the
       assertion before the fix.
   * - R7-37
     - While the cycle position was invalid every arrival was divided in one
       of three lanes of 66 core cycles, and an ingress port started a frame
       only with one of its three lookup request entries free, which came
       free at the lookup about 78 core cycles after the start word. A port
       then took at most three frames per 78 core cycles, where a link
       delivers runts and frames that end within their FCS one per 12.8 ns
       at the smallest gap. Through a chain of 300 to 900 ``TIME_SET_HI``
       writes 2 core cycles apart, links receiving such frames with 5-byte
       gaps counted ``TRUNCATED`` and ``RX_DROPPED`` frames, and good frames
       among them never reached the host.
     - high
     - ``hg_arrival_divider`` takes three quotient bits per core cycle after
       a first step on the top bit, so a divided arrival is placed 24 core
       cycles after its conversion. Each port has five lookup request
       entries and four divider lanes, and a frame that may be divided
       starts only while fewer than four such frames started in the 23 core
       cycles before. A bank chosen while none waits goes to the lookup in
       the same cycle. A divided port takes five frames per 35 core cycles,
       faster than a link at the smallest gap. The bound is stated under
       Steps, sets and cycle length changes, and the sentences that allowed
       the loss are gone.
     - Assertions ``a_lane_at_conversion``, ``a_released_when_done``,
       ``a_start_with_lane``, ``a_recent_bounded`` and the divider's
       ``a_quotient_rebuilds``. ``runt_chain_sets`` (six chains of 300 to
       900 sets and three of 300 to 900 ``CYCLE_LEN`` writes, every frame
       checked per port) lost frames in all nine chains before the fix and
       passes with it. ``runt_chain_probe`` now checks every runt per port,
       passes, and has left the known failures.
   * - R7-38
     - After every step or set the receive observation of a link stays
       invalid until the next clean count step, and the ingress port held
       every start word while it was invalid. Through a chain of sets 2 core
       cycles apart a link then took about one start per two receive
       cycles. With frames that end within their FCS at the smallest gap on
       links 0, 3 and 6 through 12,000 sets, each of those ports counted 31
       to 43 ``TRUNCATED`` and 109 to 159 ``RX_DROPPED`` frames with the fix
       of R7-37 in place.
     - high
     - ``hg_stamp_to_time`` keeps the last valid observation of its link in
       continuous time, which never steps. A stamp converted while the
       observation is invalid takes its age in continuous time and lands in
       the timeline of its conversion cycle, up to 1 ns further off, as a
       host frame does after a step. A start word waits only until the
       receive domain has been observed once since its reset.
     - Assertions ``a_observed``, ``a_held_agrees`` and ``a_held_recent``.
       ``runt_chain_long`` failed before the fix and passes with it.
       ``timestamps``, ``arrival_rx_reset``, ``reset_rx`` and
       ``host_arrival_stamps`` pass.
   * - R7-39
     - The wire projection built a lower-class launch time from a
       synchronized time sample seven cycles old, so it refused every
       lower-class commit while the bus showed a step and for 10 core cycles
       after it, also with the schedule stopped. Time sets fewer than 10
       core cycles apart stopped every lower-class frame on every port for
       the whole chain: with the schedule stopped and 3,000 sets 2 core
       cycles apart, no frame left any egress port over the middle of the
       chain, and with a reduced BE share frames were refused as
       ``BUFFER``. The egress port also drained a frame with a launch time
       that it accepted while the transmit observation was invalid.
     - high
     - The launch time of a lower-class frame is projected in continuous
       time only and carried into synchronized time in the cycle in which
       the egress port accepts the frame, with the offset of the bus cycle
       that the port's transmit observation comes from. The step settle is
       gone, and a commit waits only in the cycle that shows the step. The
       egress port accepts a frame with a launch time only with a valid
       observation while its transmitter runs. A running schedule still
       holds lower classes while the position is invalid and through the
       seek.
     - ``lower_chain_stopped`` (two chains of 3,000 and 2,041 sets, half
       sync frames, every copy within 2 us of its frame and every egress
       port at the offered rate over the middle of each chain) and
       ``lower_chain_stopped_buffer`` (BE frames at 12 to 16-byte gaps and a
       reduced share, no frame refused) failed before the fix and pass with
       it. Dispatch unit bench ``set_chain``.
   * - R7-40
     - A transmit observation lags the count edge by 2 to 3 core cycles, and
       the launch time was converted to the nearest lane, so two launch
       times converted with different observations could land up to a lane
       closer together than they are. A backlogged port gives a lower-class
       sync frame the launch time W(len) + G after the frame ahead, which
       the transmitter may reach exactly, so the later frame could be found
       late and cut after its SFD, counted as ``LATE_LAUNCH`` and
       ``SYNC_LATE``.
     - high
     - ``hg_launch_to_tx`` keeps the lane and the continuous launch time of
       the last frame it converted. A launch less than 4,096 ns after it
       whose nearest lane lies fewer whole lanes after that lane than the
       two launch times are apart takes the next lane, which is never more
       than one lane after the nearest. Every frame with a launch time
       starts within 6.4 ns of it (XGMII transmit).
     - ``sync_launch_backlog`` (backlogged BE sync frames of lengths whose
       W(len) + G leaves no room for rounding, 12 stretches each ended by a
       set, and two rounds of 622-set chains) failed on 24 of seeds 1 to 30
       before the fix and passes with it. Dispatch unit bench
       ``launch_spacing`` and ``set_chain`` check every pair of launches
       less than 4,096 ns apart against a transmit count 60 ppm slow.
   * - R7-41
     - ``make synth`` missed setup by 94.0 ps (total -69,045.7 ps). The
       decode of a queue port's ``decode_queue_q`` fed the fill select and
       the clear and load of every held and pending count of the discarded
       queue, and pre-placement buffering hung about 950 ps of buffer pairs
       on it. Through the link write of port 2 and the error injection
       select, which takes the lowest-numbered port writing a link, the
       path reached the write data of every other port's link RAM. Further
       failing groups were the sync unit's record decision into the enables
       of 512 reading flops (-80.6 ps), the TT slot RAM's read data through
       the slot compares into its own write data (-21.5 ps) and the staging
       occupancy of ingress port 0 through the start word into the capture
       of its sync slots (-11.6 ps).
     - medium
     - The queue port decodes the queue in decode a cycle early into a
       one-hot fill select and a kept copy per ingress port. The sync unit
       registers its decision as a one-hot write per master and writes the
       reading a cycle later, with the write in flight counted in the
       duplicate check and in a snapshot, and keeps the next collection
       number in a register. The slot pipeline writes the slot word a cycle
       after it is built, from registers, with bypasses for the two writes
       a read can miss. The ingress port decides its staging room a cycle
       ahead. Every change keeps the function cycle for cycle.
     - ``make synth`` on the final sources: total negative slack -1,369.8
       ps against -69,045.7 ps before. The whole design still misses by
       85.7 ps, now from a register of buffer admission (an endpoint with
       +92.1 ps before), and by 65.5 ps inside the stamp conversion of an
       ingress port, which the README lists as a known issue. Invariants
       ``fill_decoded``, ``lost_select_decoded``, ``a_staging_room`` and the
       sync unit's write checks. The slot outcome proof by k-induction and
       the bounded slot proof pass with the slot pipeline's new stage, and
       fail with either bypass removed. The queue port before and after was
       proved equivalent outside the repository.

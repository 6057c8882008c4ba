Test plan
=========

Verification runs at three levels. A transaction-level reference model,
written from the interface specification, predicts every egress frame and
every counter of the top-level tests. The hardest units have testbenches of
their own. SymbiYosys checks the buffer's cell conservation and the cuckoo
move rule at small sizes, and the same properties run as assertions in
simulation. All simulations run with Verilator, assertions on, from a random
initial state and fixed seeds.

Top-level tests
---------------

Each test is run by ``make test-<name>`` and by ``make test``. A test passes
when every egress frame and every counter matches the model and no assertion
fires. Tests that are known to fail are listed in ``dv/known_failures.txt``
with a reason. They still run, and they are reported, but they do not fail
the run.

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
       both stream-table banks and the bank lock, time set and read.
   * - ``throughput_random``, ``throughput_mix``
     - Full load on all eight ports in port permutations, random 64 to
       1,518-byte frames and a 64 and 9,216-byte mix, receive clocks up to
       100 ppm slower than transmit. No frame may be lost.
   * - ``line_rate_64``, ``line_rate_69``
     - Line rate on all eight ports with 64-byte frames (119 Mframes/s) and
       with 69-byte frames, the worst beat and cell overhead.
   * - ``multicast_all``
     - Sustained multicast to all nine destinations, free cells restored.
   * - ``host_min_size``
     - Minimum-size host frames at full AXI4-Stream rate with 64-byte frames
       on all ports, every counter checked.
   * - ``buffer_exhaustion``
     - Seven ports into one, drops counted as ``BUFFER``, then full-rate
       forwarding on every port with no loss.
   * - ``class_order``
     - Strict priority of RC and BE classes and the deficit round robin
       shares of BE1 and BE0.
   * - ``reset_core``, ``reset_tx``, ``reset_rx``
     - Each clock domain's reset alone in mid-traffic, frames before and
       after checked, and a transfer in the first cycle after each reset ends.
   * - ``ecc_multicast``
     - Single and double-bit errors injected into buffer data of a multicast
       frame, error characters on every copy, logs, counters and free cells.
   * - ``queue_ecc``
     - Single and double-bit errors in a queue link.
   * - ``table_full``
     - Insertions until one is refused, every earlier key still forwarding.
   * - ``stream_update``, ``stream_rewrite``
     - Keys inserted and deleted and stream records rewritten while traffic
       runs.
   * - ``rc_policing``
     - RC spacing around the interval and one stream arriving on four ports
       in the same cycles.
   * - ``be_rate``
     - BE token buckets.
   * - ``mac_errors``
     - Each receive error alone on each port.
   * - ``timestamps``
     - Arrival times against the start-character times with links drifting
       by ppm and the core clock offset.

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
       in each link copy and in data with cell counts afterwards, same-cycle
       descriptor write, read and release of one handle, random traffic from
       nine ports.
   * - ``dv/unit/classifier``
     - A walk forced to revisit a bucket, a full-table insertion refused with
       the table unchanged, lookups at one per cycle against a model while
       moves run, the header parser.
   * - ``dv/unit/policer``
     - Every drop reason in order, RC streams on several ports in the same
       and consecutive cycles, a stream silent for 3 s, time steps between
       frames, BE buckets.
   * - ``formal/buffer``
     - Cell and reference-count conservation at two ports and 16 cells,
       including a pop and a splice on one list in adjacent cycles (bounded).
   * - ``formal/classifier``
     - A cuckoo move never hides a present key, at 8 entries.

Mutants
-------

``dv/mutants/mutants.tsv`` lists one-line faults planted deliberately to
measure the tests. Each row names the line, the original and mutated text and
the test expected to catch it. ``make mutants`` applies each fault to a copy of
the tree and runs that test. A mutant that the test does not catch needs a new
test or a proof that it is equivalent.

Cases for parts not built yet
-----------------------------

Time-triggered dispatch, synchronization and reconfiguration are not built.
The rules below are part of their specification, and each becomes a test when
the part is built.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Case
     - Rule and test
   * - Guard band
     - A lower-class frame is committed only if its projected start, its wire
       time, the largest interframe gap and the launch error together end no
       later than the next TT entry. Test: BE frames of every length offered
       just before TT entries, TT start error measured, and the proof that no
       lower-class frame overlaps a TT slot.
   * - Unusable gaps
     - The validator records each port's largest usable gap per bank, and a
       dispatcher drops and counts an RC or BE head frame that cannot fit in
       it, including frames queued before an epoch change. Test: a 1,518-byte
       BE frame at the head of a queue on a port whose TT entries are 1 us
       apart.
   * - Target cycles across a commit
     - The validator refuses a schedule in which the last old-epoch frame of a
       stream present in both banks shares its first reachable entry after
       activation with a new-epoch frame. Test: the window and entry moved
       from 800 us and 100 us to 200 us and 500 us in a 1 ms cycle.
   * - Window against entry
     - The validator refuses an entry that lies inside its stream's window
       plus maximum frame time, admission latency and dispatch lead. Test: a
       window closing just after its entry, and an entry before the window
       (wrap case), checking each frame's target cycle.
   * - Activation boundary
     - The validator checks the active bank's last entry against the shadow
       bank's first entry across the boundary, and a commit cannot be
       refused after its commit point. Tests: a long last frame before the
       boundary, a sync master lost before and after the commit point, and 20
       commits under full load.
   * - One reading per master
     - The sync unit accepts at most one reading per master and integration
       cycle, only from the port and stream configured for that master, and
       counts the others. Test: a faulty master sending two frames per cycle,
       also under another master's identifier.
   * - Residence time
     - Sync frames carry a launch tag at their projected start, and residence
       time uses continuous time. Test: sync frames queued behind a jumbo
       frame while the time base steps, checking the forwarded correction.

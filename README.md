# Hinge-TTE

Hinge-TTE is an eight-port 10 Gb/s time-triggered Ethernet switch block,
written in SystemVerilog for a 575 MHz core clock in ASAP7. Frames are stored
and forwarded through a shared 512 KiB cell buffer protected by SECDED,
classified by exact match on destination address and VLAN ID, and policed at
admission. Each egress port sends its scheduled (TT) frames at offsets from a
cyclic dispatch table in synchronized time and fills the time between them
with rate-constrained (RC) and best-effort (BE) frames, using guard bands so
that no lower-class frame delays a TT slot. The switch keeps its time
synchronized to up to eight sync masters, tolerating one faulty master, acts
as a transparent clock for the sync frames it forwards, and swaps its
schedule on every port in the same cluster cycle after validating it in
hardware. The block is configured through AXI4-Lite and exchanges management
frames with a host over AXI4-Stream.

```
 XGMII rx[8] --> MAC rx --gray FIFO--> ingress port[9] --> classifier --> stream table
 host AXI-S in ------------------------^     |  beats, sync    |       (two banks)
                                             |  records        v
                                     buffer manager <---- admission (policer, enqueue)
                                     (cells, links,            |
                                      free lists, refcounts)   v
                                             ^            queue manager (RC/BE FIFOs, TT slots)
                                             |                 |
 XGMII tx[8] <-- MAC tx <--gray FIFO-- egress port[9] <-- dispatcher[9] <-- dispatch tables
 host AXI-S out <--------------------------^   (editor)        ^            (two banks)
                                                               |
                              sync unit --> time base --> reconfiguration controller
                                                               (validator, epochs)
 AXI4-Lite <--> management (registers, indirect tables, counters, ECC logs, interrupts)
```

## Features

- Eight XGMII ports (64-bit data, 8 control bits, single data rate) with
  start on lane 0 or 4, FCS check and generation, runt, oversize and code
  error detection, deficit idle count, 3.2 ns ingress and egress timestamps,
  launch-time hold for tagged frames, transmit underrun ended with an error
  character, a sync frame that would start late cut after its preamble so
  that no wrong correction leaves the port, and gray-pointer FIFOs whose two sides restart together after a
  reset of either clock domain.
- AXI4-Stream host input and output, 64 bits, with padding of short frames
  and frames with a malformed `tkeep` dropped.
- Two-way cuckoo classifier, 2 x 512 buckets of four entries, one lookup per
  core cycle, with an insertion engine that moves up to 16 entries while
  lookups continue and refuses a full-table insertion without side effects.
- Admission pipeline: receive status, stream validity, TT window, length and
  synchronization checks, RC policing by virtual scheduling, per-port BE
  token buckets and buffer admission per port and class, every drop counted.
- Buffer of 8,192 cells of 64 bytes with four free lists, duplicated SECDED
  cell links repaired from each other and written back when corrected,
  reference counts for up to nine destinations and per port and class
  reserved shares and shared thresholds.
- Two RC and six BE queues per port with SECDED queue links, strict priority
  with deficit round robin on the two lowest classes, and a two-frame TT slot
  per stream and port. A double-bit queue link error returns the admission
  charge of every frame it discards and counts their cells as lost, so the
  free and lost cell counts always account for the whole buffer.
- Time-triggered dispatch: per port two banks of 1,024 entries, a table walker
  that handles each entry 256 ns ahead of its time, late, empty and full slots
  counted, a guard that keeps every RC and BE frame clear of the next entry,
  a drop of lower-class frames that fit no gap of the table, and a scrubber
  for frames of streams no longer routed. The seek after a start passes over
  every entry within the activation margin, so frames committed before the
  start cannot delay an entry. After a step, a time set or a cycle length
  change, a running schedule holds lower classes until the seek has found
  the next entry, and a stopped one never holds them.
- Reconfiguration: a hardware validator (sorted offsets, spacing, windows
  against entries, routing, the transition between banks), commits at a named
  cluster cycle with refusal codes and abort, a commit refused while a shadow
  write is still in progress, and one epoch flip seen by every port in the
  same core cycle. The commit point and the outcome of every request around
  it are specified to the core cycle.
- Synchronization: sync frames on EtherType 0x88B5, one reading per master and
  integration cycle from its configured port and stream, a fault-tolerant
  average without a divide, a PI rate servo, coldstart, integrating,
  synchronized and loss-of-sync states, and a one-step transparent clock on
  continuous time.
- Time base with 64.32 ns synchronized time, continuous time, cluster cycles,
  held steps during a commit and a time bridge to every clock domain.
- AXI4-Lite registers, indirect table access with read-back, 64-bit counters
  per port, reason and stream, ECC logs with error injection, a low-water
  mark of free cells, and a level interrupt. The register map is in
  `sw/hg_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, file list `rtl/hg_top.f` |
| `dv/` | Testbench, reference model, tests, unit testbenches, mutant table |
| `formal/` | SymbiYosys proofs |
| `doc/` | Interface specification, design review, test plan |
| `syn/` | OpenROAD flow configuration for ASAP7 |
| `sw/` | C register header |

## Running

`bash .ci/run` installs what the flow needs (tshark, ccache and rsync from
Debian, scapy from PyPI) and runs `make ci`. `make ci` runs lint, elab,
test, the macro tests, coverage, formal and mutants side by side. The
builds, test runs, proof tasks and mutants share one job slot per core
(`CI_JOBS`, the core count by default) through the make jobserver, so no
more jobs run than there are cores. The coverage run, the mutants and the
macro tests are started first, because each begins with a testbench build
that its runs wait for. The proof tasks follow, longest first, and lint
and elab come last.

The test verdicts of `make ci` come from the coverage run, which builds
the testbench once with assertions and coverage on and runs every
top-level test and unit testbench once. A failure, crash or time-out in
that run fails the test target, as in `make test`, which is still there on
its own. Each proof task is a target of its own (`make formal-<task>`, all
of them by `make formal`). Some tasks use smtbmc with bitwuzla, `abc bmc3`
or btormc in place of smtbmc with yices, because it passed the same depth
several times faster. The mutant rows of one testbench are built together
in a copy of the tree, each mutated line selected at run time by
`+MUTANT=<n>` (see the test plan), because a mutated line changes
Verilator's one model header and with it every object file of the bench.
ccache does not help there or in a clean clone, as it passes every compile
that includes Verilator's precompiled header straight to the compiler.

Every target's log is kept in `build/ci`, with its wall time and CPU time
(user and system time of all its processes) in `<target>.times`. The run
ends with a table of each target's result, wall time and CPU time, and the
same for the whole run.

| Target | What it does | Wall time in `make ci` | CPU time |
|---|---|---|---|
| `make lint` | Verilator `-Wall` and slang on `hg_top`, in the flop build and in the silicon build (`HG_RAM_MACROS`, with the register file models) | 1:20 | 1:21 |
| `make elab` | Yosys reads the design and rejects latches, loops and bad nets, in the flop build and in the silicon build (the register files as black boxes) | 1:31 | 1:48 |
| `make test` | Unit testbenches, every top-level test and the macro tests | in `make ci` taken from the coverage run and `make test-macros` | |
| `make test-macros` | Four top-level tests on the silicon build (`HG_RAM_MACROS` with the register file models), in `build/test_macros` | 16:19 | 16:18 |
| `make coverage` | Line and branch coverage of `rtl/` over every test, and the test plan's cover points; in `make ci` also the test verdicts | 60:13 | 158:58 |
| `make formal` | SymbiYosys proofs, 17 tasks | 0:01 to 11:40 per task | 31:08 in all |
| `make mutants` | Planted one-line faults, each run against its test | 26:52 | 28:14 |
| `make test-long` | The long throughput runs, outside CI | | about 17 and 8 minutes |
| `make synth`, `make synth-unit UNIT=<unit>`, `make pnr`, `make gl-synth`, `make gl` (`make gl-reset` and `make gl-forwarding`), `make gl-rtl` | Synthesis and timing, layout and gate-level tests (see `syn/README.md`) | outside CI | |

The times are from `bash .ci/run` with an empty `HOME` and `CI_JOBS=4` on
the final sources, on an 8-core machine that also ran the whole-design
synthesis, the gate-level targets and unit syntheses, so the CPU times are
higher than on an idle machine. `bash .ci/run` took 1:00:21 of wall time, and
`make ci` took 60:13 and 237.8 CPU minutes (user and system). It ran 108
top-level tests, 17 unit testbench configurations and the four macro tests,
with no known failure. The two-core time was not measured on these sources:
a run with `taskset -c 0,1` and `CI_JOBS=2`, started beside the layouts, was
stopped unfinished after 75 minutes with 62 of the 125 test runs and 10
targets done. On the sources before, it took 84:23 of wall time and 167.8
CPU minutes.

## Measured results

Figures come from `make test` on seed 1 (the results line of each named
test, the same as `make test-<name>`), from `make coverage` and `make
mutants` in the last `make ci`, and from `make synth-unit` at the slow
corner. Targets are the requirements'.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| TT start at the XGMII against its scheduled time, 2,984 TT frames on all ports with BE at line rate, core clock 100 ppm off | within 6.4 ns | -4.71 to +0.63 ns | `make test-tt_accuracy` |
| TT start at the XGMII with the sync servo correcting rate, four masters and one faulty, core clock 90 ppm off, commits while synchronized, one with a master lost and one with a step held | within 6.4 ns; the commits activate as written | -4.23 to +0.62 ns over 73 TT frames; 4 activations at their cycle, 58 frames of shared streams sent, 0 lost | `make test-sync_reconfig` |
| Switch time against the correct masters' midpoint from the tenth 50 us integration cycle, four masters re-aligned to within 5 ns of true time at each integration cycle start and drifting at up to 100 ppm within it, and one faulty | within 20 ns | worst -5.9 ns over 110 cycles | `make test-sync_target` |
| Reconfiguration, 20 commits among three schedules under full load | no TT frame of a shared stream lost, duplicated or outside its window | 308 frames of shared streams sent, 0 lost, 0 unexpected, 0 away from their entry time; 14,090 BE frames offered, 13,967 forwarded | `make test-reconfig_target` |
| Best-effort loss at full load, random 64 to 1,518-byte frames | none lost | 0 of 1,734 frames lost, 9.69 to 9.80 Gb/s per port, peak occupancy 246 cells (`FREE_CELLS_MIN`) | `make test-throughput_random` |
| Best-effort loss at full load, 64 and 9,216-byte mix | none lost | 0 of 512 frames lost, 9.84 to 9.97 Gb/s per port, peak occupancy 2,206 cells | `make test-throughput_mix` |
| Best-effort loss at full load for at least 1 ms per permutation, random 64 to 1,518-byte and 64 and 9,216-byte frames | none lost | 0 of 86,087 and 0 of 12,951 frames lost, peak occupancy 265 and 2,209 cells (`FREE_CELLS_MIN`) | `make test-long` |
| 64-byte frames on all eight ports | line rate | 14.869 to 14.879 Mframes/s per port, none lost | `make test-line_rate_64` |
| 69-byte frames on all eight ports | line rate | 14.032 to 14.046 Mframes/s per port, none lost | `make test-line_rate_69` |
| BE frames of 60 to 300 bytes on every port through bursts of 300, 37 and 47 `TIME_SET_HI` or `CYCLE_LEN` writes 2 to 44 core cycles apart | every frame received and forwarded | 0 of 1,667 and 0 of 1,636 frames lost, no receive error counted | `make test-time_set_burst`, `make test-cycle_len_burst` |
| TT frames from the links through 12 rounds of `TIME_SET_HI` bursts under line-rate BE traffic, schedule running | admitted in their window by the cycle position in the new time, and sent by the entry of their admission cycle | 327 of 327 admitted frames sent on time, 360 counted `TT_WINDOW`, 0 receive errors | `make test-tt_admission_set_burst` |
| 64 to 68-byte BE frames at the smallest gap on every link, with TT frames among them, through chains of `TIME_SET_HI` writes 2 core cycles apart (longest 22.7 us), across a commit and its retire interval | every frame received and forwarded, TT frames admitted and sent as the rules give them | 17,969 BE frames offered, 0 receive errors, 0 unexpected; 160 of 160 TT frames admitted inside a chain sent by the entries of their admission cycle | `make test-recv_chain_min_gap` |
| 64-byte sync-type frames at the smallest gap on every link through two chains of 3,000 `TIME_SET_HI` writes 2 core cycles apart | every frame received | 8,880 frames offered, 0 receive errors | `make test-sync_frames_chain` |
| Runts, frames that end 0 to 4 bytes after the SFD and 64-byte frames at the smallest gap on every link through nine chains of 300 to 900 `TIME_SET_HI` or `CYCLE_LEN` writes 2 core cycles apart, and on three links through one chain of 12,000 | every frame received | 16,610 short frames counted as `RUNT` and 899 good frames at the host, 0 receive drops; 9,468 short frames and 794 good frames through 41.7 us, 0 lost | `make test-runt_chain_sets`, `make test-runt_chain_long` |
| 60 to 64-byte frames at 20 to 40-byte gaps, half of them sync frames, through chains of 3,000 and 2,041 `TIME_SET_HI` writes 2 core cycles apart with the schedule stopped | lower classes at line rate, no frame refused | every egress port at the offered rate over the middle of each chain, frame to copy at most 333 ns inside a chain, 0 refused, 1,648 sync frames whole | `make test-lower_chain_stopped` |
| BE sync frames backlogged at their projected spacing W(len) + G, in 12 stretches ended by time sets and two rounds of 622-set chains | every sync frame whole at its launch time | 9,466 sync frames whole, 5,054 pairs at the projected spacing, 0 `LATE_LAUNCH`, residence error at most 4.67 ns | `make test-sync_launch_backlog` |
| Ingress timestamp error, links drifting by ppm | within 5.2 ns | +0.79 to +3.08 ns | `make test-timestamps` |
| Residence time added to forwarded sync frames under load, time set while queued | within 6.4 ns | worst 3.21 ns | `make test-sync_residence` |
| Arrival time of host frames offered back to back, in the correction field of forwarded sync frames and in `ARRIVAL_LO/HI` | within 1 ns of the first beat's handshake edge | worst -0.96 ns over 156 sync frames, -0.96 ns over 32 reads | `make test-host_arrival_stamps` |
| Core clock, post-synthesis, per unit | 575 MHz | all twelve units synthesized alone meet setup at the slow corner, least slack +93.2 ps (`hg_egress_lane`), five units on the final sources and the others on sources before the clock-gated RAM read ports; table in `syn/README.md` | `make synth-unit UNIT=...` |
| Planted one-line faults caught | 30, at most two waived | 44 rows: 40 killed, 2 proved equivalent (M07 by eqy, M05 at its outputs by a miter), 2 waived | `make mutants` |
| RTL lines and branches run by all tests, and the test plan's cover points | 90% of lines and of branches, every cover point | 99.2% of lines, 98.0% of branches, 45 of 45 cover points | `make coverage` |

Proofs from `make formal` (SymbiYosys), each at the reduced size given in
its `.sby` file, one make target per task (`make formal-<task>`). Every task
passed in the last `make ci`. The longest took 11:40 of wall time (`formal-overlap-bmc`):

| Property | Result |
|---|---|
| Cell and reference-count conservation (buffer) | bounded, passes to depth 32; its covers are reached by step 31 |
| A cuckoo move never hides a present key | proved by k-induction at depth 4 from any consistent table, with invariants that tie the insertion engine's path to the table; covers reach a moved key looked up (step 12) and a four-move insertion (step 24) |
| Epoch atomicity across ports, a pending commit always activates | proved by k-induction at depth 12, two ports |
| No lower-class frame overlaps a TT slot | guard arithmetic proved by k-induction; on one dispatcher with 8-entry tables, a guarded commit ends before the next entry and a sent TT frame resolves at its entry time, proved by k-induction at depth 10 with schedule stops allowed; the entry resolved next lies after the lower-class frames ahead of it, bounded, passes to depth 28 in the general environment and to depth 32 in a narrowed one (one RC queue, a 1,024 ns cycle with two entries); the dispatcher's own invariants bounded to depth 20; the cover reaches a lower-class frame committed and ended on the wire ahead of an entry at step 31 |
| Every admitted TT frame sent in its slot or counted late within one cycle | proved by k-induction at depth 6 on the slot pipeline and slot service with two streams; the older harness of the slot pipeline alone bounded, passes to depth 18 |

Each property also runs as concurrent SVA in every top-level test
(`dv/tb/hg_tb_buffer_check.sv`, `hg_tb_cuckoo_check.sv`,
`hg_tb_epoch_check.sv`, `hg_tb_guard_check.sv` and `hg_tb_slot_check.sv`).

Synthesis, layout and gate-level results per unit, each with its make
target, are tabulated in `syn/README.md`. Every unit of `hg_top`
synthesized alone at production size met setup at the slow corner after
pre-placement buffering, with the least slack in `hg_egress_lane` (+93.2
ps), and hold failed only at flops of `hg_mac` that drive its output ports
directly (-25.5 ps, with ideal clocks). `hg_ingress_port`, `hg_queue_port`,
`hg_sync`, `hg_egress_lane` and `hg_policer` were synthesized on the final
sources, the others on sources before the clock-gated RAM read ports. The
whole design on the final sources fails setup by 85.7 ps (see Sign-off).

## Sign-off

The design is not signed off for release 1.0. The whole design fails setup
at the slow corner by 85.7 ps on the final sources, `hg_ingress_port` has not
been laid out since its last changes, the layouts of `hg_policer`,
`hg_classifier` and `hg_mgmt` failed after two attempts each, and
`hg_buffer_manager` has had one layout attempt.

| Step | Result | Make target |
|---|---|---|
| Whole design synthesized and timed at full size | fails on the final sources: 1,454,696 cells, 2,571 register files and 1,435 clock gates, 875,308 um2, setup -85.7 ps at the slow corner (total -1,369.8 ps), from `return_repeated_q` of buffer admission through its return and share sums into `apply_from_reserved_q`, an endpoint with +92.1 ps in the synthesis before on the same buffer sources, and -65.5 ps inside the stamp conversion of an ingress port; hold -25.5 ps at the fast corner with ideal clocks. The total negative slack fell from -69,045.7 ps, where the queue port decode, the sync unit's record decision, the TT slot RAM and the staging room of the ingress port failed (R7-41), to -1,369.8 ps. The best figure of this target is -11.7 ps, on sources before the RAM wrappers kept a held read copy | `make synth` |
| Units synthesized alone at full size | all twelve met setup at the slow corner, the least slack +93.2 ps (`hg_egress_lane`); hold failed only at the output port flops of `hg_mac` (-25.5 ps). `hg_ingress_port`, `hg_queue_port`, `hg_sync`, `hg_egress_lane` and `hg_policer` were synthesized on the final sources, every other unit on sources before the clock-gated read ports (table in `syn/README.md`) | `make synth-unit UNIT=...` |
| Layout on the final sources | `hg_scrubber`, `hg_mac`, `hg_reconfig`, `hg_sync`, `hg_egress_lane` (port 0, 1,024 dispatch entries) and `hg_queue_manager` (512 cells, 64 streams, two ports) pass: every net routed, 0 router DRC violations, no negative setup or hold slack at either corner | `make pnr-unit UNIT=...` |
| Layout on older sources, still valid | `hg_host_port` and `hg_time_base` passed, and neither their files nor the package types they read have changed since | `make pnr-unit UNIT=...` |
| Layout of `hg_ingress_port` | passed on the sources before its receive and timing changes (R7-37, R7-38 and R7-41), at 48,999 cells, and was not laid out on the final sources, where the unit synthesizes to 54,873 cells. Its detailed routing peaked at 21.5 GB before the change, so it cannot run beside the whole-design synthesis or another layout on this machine, and this release's layouts ran out of time first | `make pnr-unit UNIT=hg_ingress_port` |
| Layout of `hg_policer`, `hg_classifier` and `hg_mgmt` (64 streams) | failed after two attempts each on older sources: the detailed routing of `hg_policer` and `hg_mgmt` did not fit in the machine's 23 GB, and the placement of `hg_classifier` left cells unplaced among its 232 register files. `hg_policer` has changed since and was not attempted again | `make pnr-unit UNIT=...` |
| Layout of `hg_buffer_manager` at 512 cells | one attempt on older sources, stopped in global routing; its failing path after clock tree synthesis has since been registered | `make pnr-unit UNIT=hg_buffer_manager` |
| Reduced netlist started from X in Icarus leaves reset with every control output known | passes on the netlist of the final sources (659,051 cells), with the library's clock gate model and register file models that drive X after every read clock edge without a read: `READY` at core cycle 542, every control output known to core cycle 646 | `make gl-reset` |
| Reduced netlist passes the gate-level forwarding test | passes, 5 of 5 frames in 1,664 core cycles, on the same netlist | `make gl-forwarding` |
| The same two tests on the RTL at the reduced sizes | both pass, `READY` at core cycle 542, 5 of 5 frames in 1,664 core cycles | `make gl-rtl` |

`make pnr` lays out every unit of `hg_top` but the reset synchronizers and
the transmit cycle counter, one at a time from the one `config.mk` and SDC,
at the sizes given in `syn/README.md`. The reduced netlist of the gate-level
targets has two ports, 512 cells, 16 streams, 8 buckets and 16 entries
(`make gl-synth`).

## Known issues

| Item | Reason |
|---|---|
| `make synth` on the whole design | Not closed after eight attempts, the last one on the final sources: setup -85.7 ps at the slow corner (total -1,369.8 ps) for 1,454,696 cells, 2,571 register files and 1,435 clock gates (875,308 um2) in 2 h 28 min on a machine shared with the CI run and the gate-level targets, peak 10.2 GB. The paths that failed before, from the queue port decode (-94.0 ps), the sync unit's record decision, the TT slot RAM and the staging room of the ingress port, were restructured in the RTL (R7-41). The worst path is now from `return_repeated_q` of buffer admission through its return and share sums into `apply_from_reserved_q`, unchanged RTL whose endpoint had +92.1 ps in the synthesis before, so the mapping of the whole design moves this path by about 180 ps from run to run. The next is -65.5 ps inside the stamp conversion of ingress port 2 (`half_pipe_q` to `partial_q`). Neither has been restructured. The best figure of this target stays -11.7 ps, on sources before the RAM wrappers kept a held read copy. Hold fails by 25.5 ps at the fast corner, with ideal clocks, the figure of the flops of `hg_mac` that drive output ports directly. |
| `make pnr` | Not passed. On the final sources `hg_scrubber`, `hg_mac`, `hg_reconfig`, `hg_sync`, `hg_egress_lane` and `hg_queue_manager` (at its reduced size) pass, `hg_scrubber`, `hg_mac` and `hg_reconfig` laid out on sources that differ from the final ones only in package fields they do not read and in files of units they do not contain. `hg_host_port` and `hg_time_base` passed on older sources, and neither their files nor any package type they read has changed since. `hg_ingress_port` passed on the sources before its receive and timing changes and has not been laid out on the final sources: its detailed routing peaked at 21.5 GB before the change, so it can run only alone on this machine, and the whole-design synthesis, the CI runs and the other layouts of this release took the time first. `hg_policer`, `hg_classifier` and `hg_mgmt` (at its reduced size) failed after two attempts each on older sources (rows in the layout table of `syn/README.md`): the detailed routing of `hg_policer` and `hg_mgmt` grew past the machine's 23 GB, and the placement of `hg_classifier` left cells unplaced among its 232 register files. `hg_policer` has changed since (R7-34) and was not attempted again. The layout of `hg_buffer_manager` at its reduced size has had one attempt, on older sources, stopped in global routing. A detailed routing holds 6 to 22 GB on this machine, so only one runs at a time. No ECO or metal change was made, so no such script is kept. |
| Gate-level tests | The top-level testbench of `dv/tb` needs eight ports and is not run on a netlist. The reduced netlist runs only `make gl-reset` and `make gl-forwarding`, without delays. |
| Hold at output ports | -25.5 ps (total -2,220.9 ps) in `hg_mac` at `rx_count_gray_o`, `xgmii_txd_o` and `xgmii_txc_o`, on flops that drive an output port directly, after synthesis with ideal clocks. The output delays count from the clock's arrival at a flop of the unit, so in layout these ports need about 64 ps of path after their flop, which hold repair adds (+7.3 ps in the layout of `hg_mac`). |
| Queue discard double fault | A multicast frame whose copies are discarded in two queues, by two independent uncorrectable queue link errors while it is queued on both, is counted by both discards. `LOST_CELLS` then reads up to that frame's cells too high while other frames are in use, and the admission charge of its ingress port and class up to as many cells too low. Both are exact again once the buffer drains. The limits are specified under Queue link errors and checked by `queue_ecc_double_fault`. |
| Bounded proofs | Buffer conservation passes to depth 32, the overlap check that the entry resolved next lies after the lower-class frames ahead of it to depth 28 (32 in a narrowed environment), the dispatcher's own invariants, with an egress port that pauses a cycle after each fetch it takes as the real one does, to depth 20, and `hg_slots.sby` to depth 18, because its harness knows the watched frame only by its handle, which repeats after 8,192 enqueues. The guard arithmetic, the epoch properties, the cuckoo move check, the slot outcome checks (with the slot service's held fetch) and the overlap checks on guarded commits and sent TT frames are proved by k-induction. The resolution check and the dispatcher's invariants cannot be proved in a harness that bounds neither the slot answer nor the egress port's acceptance: an entry held about 2^31 ns behind a scrub discard reaches the 32-bit compare with a wrapped time, and with the egress port always ready the wire projection can run ahead of time without bound. The buffer proof would need invariants over its linked free lists, which are not written. The proofs read the RTL with `FORMAL` defined, which turns the assertions of every module in a harness into clocked immediate ones, so they are proved or bounded together with the harness properties. Each `.sby` file gives its reason. |
| Fetch offers of lower classes | The slot service keeps an offered TT frame asserted and unchanged until the egress port takes it, which the slot outcome proof checks. A lower-class offer of the dispatcher may still change, or give way to a TT offer, while it is not taken. This is safe because the egress port reads a fetch only in the cycle in which it accepts it, and no proof states that rule at the egress port. |
| Table command cycles left open | The specification gives no completion cycle for `INSERT`, `DELETE`, `LOOKUP`, `STREAM_READ` or a `STREAM_WRITE` refused as `LOCKED`, and no cycle for `WRITE_REFUSED` of a refused entry or `TABLE_LENGTH` write, which the design sets in the cycle the schedule block takes the write, two cycles before the write is performed. `table_status_cycles` accepts every cycle the specification allows. A clear of an interrupt status bit set in the cycle of its write, or earlier, cannot be placed on the bus, so the set-versus-clear rule is not tested for those bits, nor for `INSERT` refused as `FULL` or a `LOCKED` write caused by an armed commit. |
| Cycle lengths that do not divide 2^64 | When the cluster cycle does not divide 2^64, the last cycle before the wrap of synchronized time is cut short. A TT frame admitted in that cycle and served by an entry after the wrap is compared by its cycle number, floor((2^64 - 1) / L) mod 2^32, against 0 as a signed difference, so it can be discarded as `TT_LATE` or keep its slot, and the specification does not say which. `policing_wrap_short_cut` gives every frame admitted before the wrap an entry before it. |
| Empty received frames | A frame that ends four bytes or fewer after its SFD is stored and counted with length 0 (specified). The MAC unit testbench and `policing_wrap_short_cut` send such frames, but never while the receive FIFO is full. |
| Short receive gaps | The receiver loses without counting a frame whose start character follows a terminate by fewer than 4 bytes when it starts on lane 4 in the terminate's word, or on lane 0 after a frame that started on lane 4. The specification only promises frames that follow a terminate by at least 5 bytes, the IEEE 802.3 minimum at a receiver. `rx_dropped_init` sends its frames 5 bytes apart, with starts on both lanes. |
| Lower-class head fetch | The lower-class selection assumes that a queue shows its next head three cycles after its pop (`HEAD_FETCH_CYCLES`), and no assertion ties that count to the queue manager, so a longer fetch there would let a lower class pass a queued frame again. The deficit round robin adds one quantum per turn, and a turn takes three to four core cycles, so quanta that add up to less than about 9 bytes, or a quantum under about 7 bytes while the other queue is empty, leave the port idle between frames (a 9,216-byte frame behind a quantum of 1 byte waits about 48 us). The specification sets no lower bound on the quanta. |
| Lower-class frames across a step | A lower-class frame committed before a step, a time set or a cycle length change was guarded against the old timeline and keeps its place on the wire, so an entry due within about 7.4 us of that instant can still start late (counted `LATE_LAUNCH`; a sync frame is then cut, as `sync_late_launch` shows). Frames committed after it wait until the seek ends and are guarded (`step_guard`), and entries 12,288 ns or more after the position is valid again are on time. After a time set, or while the rate is corrected, the guard can be up to 1 ns stricter than its written rule (specified). |
| Buffer refusals judged within bounds | The reference model judges every frame that buffer admission may refuse in the nine tests that overload BE0 on purpose, against a high and a low bound of the cells charged to its ingress port and class and to the shared pool. The cycles of the decision and of the release are not visible at the XGMII, so frames between the bounds may go either way. Each test prints how many there are, for example 6,361 of 18,895 in `tt_accuracy` and 245 of 280 in `buffer_exhaustion`, where no frame is bound to be refused. The low bound releases a copy's cells 400 ns before its start at the XGMII, the earliest its egress port can have read its last cell. |
| Power-up on other seeds | The XGMII transmit pin register takes the transmitter's asynchronous reset and drives idle. In silicon the pins are idle from the assertion of `rst_tx_ni`. In a two-state simulation whose reset synchronizer starts low they are idle from the first transmit clock edge, because no falling edge reaches the flops below it, and core-domain outputs likewise reach their reset values at the first core clock edge. `forwarding`, `registers`, `sync_checks` and `tt_guard` pass with `TEST_SEED` 2, 3, 5, 7 and 9, and every top-level test passed with seed 7 before `step_guard` and `sync_step_collections` were added. `make test` and `make ci` run seed 1. A frame whose terminate word is on the pins when the transmit reset asserts is counted `SENT` although the word is cut (specified), and the reference model does not follow that rule, because no test resets in the first half of that cycle. |
| Synchronization closes in the tests | The sync environment takes every close point and `SYNC_COLLECTION` from the marks of the test's enables, sets and judged steps, for a mark below D and a step of any size (`sync_step_collections` steps back by 12 us and forward by 32 us with D = 30 us, and judges closes at D after sets to 2 us and 1 us). `sync_step_back_delay` steps back by more than D and by more than L + D, and `sync_step_below_zero` below time 0, which the time base takes modulo 2^64. A step is assumed to take effect 39 core cycles after its close. `tt_late_full_empty`, `reconfig_corners` and `reconfig_refusals` follow the closes but do not check `SYNC_COLLECTION`. |
| Transmit gap maximum | The maximum gap of 15 bytes and the mean of 12 bytes apply only while the next frame is ready, which the monitor cannot see at the XGMII. They are checked inside windows that `throughput_random`, `throughput_mix`, their long versions and `buffer_exhaustion` declare while their queues are backlogged. The line-rate tests declare none, because each egress port there is fed at no more than its own rate. |
| Late entries more than a cycle behind | An entry handled more than one cluster cycle after its time gets a launch time a whole number of cycles after its entry time. The frame still leaves at once and is counted late. |
| Cycle timing not all observable | `reconfig_races` and `cycle_timing` test at exact core cycles the commit point, the stream write window, the end of the retire interval, the step hold (h + 1 and h + 2), a held time set applied in b + 11, the controller's epoch flip in b + 3 (read back in b + 4 and b + 5) and the end of the entry write window. The consumers' view of the flip in b + 5 is not tested, because the flip leaves the bank of every cycle unchanged and shows nowhere outside `hg_top`. The first cycle of the entry write window (s - 1) is not tested either, because the schedule block serves one access at a time, so no later access can reach that cycle. |
| Area | The ingress ports keep their time snapshots and the per-frame FIFOs under 1,024 bits in flops. Register files are most of the area: 1,088 in the queue manager and 836 in the buffer manager. The areas are those of the PDK's fake register-file views. The held-cell counts for queue link errors make one egress queue port 30,086 cells (`make synth-unit UNIT=hg_queue_port`). |
| Mutants | Two survivors are waived with reasons in `dv/mutants/mutants.tsv`, the most the requirements allow. M06 (the receive cap flag) is believed equivalent: a two-copy simulation of frames of 9,190 to 9,250 bytes showed no output difference, and a miter proof by k-induction passed outside the repository, but the runner's own miter proof fails because the receiver's unreset data registers start different in the two copies. M43 (the walker's generation count on a reload) is not equivalent at the walker's outputs, and no test shows the difference. M39 and M40 are killed only by `sync_coldstart`. |
| Coverage exclusions | Function bodies that return from inside an `if` or `case` are excluded, because Verilator 5.052 counts none of their arms, so misses inside them are hidden. |
| File size | `hg_top.sv` has about 900 lines of instances and wiring, above the 600-line guide. Moving each port's dispatcher and egress port into `hg_egress_lane` saved only 18 lines, because the lines are port lists. |
| Wall-clock limits under load | On a machine loaded far beyond its cores, `tt_guard`, `tt_accuracy`, `sync_faulty`, `sync_coldstart` and `reconfig_target` overran the 600 s limit of `make test` and passed with a longer one. `make ci` runs no more jobs than cores. |
| Short core resets | The specification sets no minimum width for a core reset. A probe simulation of one MAC found that, with a core reset shorter than about 25 ns, the `SENT` report of a frame finished during the reset can reach its egress port after the release (101 of 6,000 trials), where the egress port would likely pair it with its next frame, and a frame arriving during such a reset can be counted as `RX_DROPPED`, which the specification excludes. No test resets the core for less than 50 core cycles. |
| Core reset at the transmit pins | The rule for frames on the wire at a core reset (Clocks, resets and initialization) was found from the RTL and a probe simulation of one MAC. `reset_core` stops predicting during the reset and accepts anything on the pins then, so no top-level test checks the third and seventh transmit edges of that rule. `reset_first_access` checks that frames with at least 256 bytes left end with an error character. |
| Host frames across a step | A host frame whose first beat is taken before a step and whose start word reaches the ingress port after it gets its arrival in the new timeline, as a receive stamp does, up to 1 ns off, and its sync record is not marked `STEP` although the step took effect after its first beat. |
| Cycle length changes | The specification gives no cycle in which a `CYCLE_LEN` write takes effect. `STATUS.CYCLE_VALID` falls about two core cycles after the write, so a frame converted in those two cycles is judged on the old length. `tt_admission_after_set` starts its frames at least 20 ns after the write. An arrival before the wrap of synchronized time at 2^64 that is converted on a valid position after the wrap borrows a full cycle length from cycle 0, which is wrong when the last cycle before the wrap was cut short. |
| Gated read clocks in layout | Clock tree synthesis builds a tree of its own below each read clock gate and does not balance it with the flop tree. In `hg_ingress_port` the gated read clocks of the staging RAM reached the macros about 250 ps before the flop clocks reached the flops, so the short paths from the macros into flops failed hold by 19.4 ps at the slow corner after routing until hold repair was given a margin of 40 ps. The skew in the passing layouts of `hg_mac`, `hg_reconfig` and `hg_queue_manager` was not read out. |
| Launch lane rule under drift | A frame with a launch time less than 4,096 ns after the one before it takes the lane after its nearest one when the nearest lies fewer whole lanes after that frame's lane than their launch times are apart (XGMII transmit). The rule counts whole lanes in continuous time, so a long unbroken run of such frames, each lifted a lane, could build up the difference between the transmit clock and continuous time, and a frame could then be late by a lane. It needs about 1 ns built up over consecutive lifted launches, and no test has produced it. |
| Two-core CI time | Not measured on the final sources (see Running). `make ci` used 237.8 CPU minutes on the 8-core machine while the synthesis ran beside it, against 190.0 on an idle machine before, and 167.8 minutes had taken 84:23 on two cores, so the two-core run may now come close to the two-hour limit. `formal-overlap-bmc` takes 11:40, up from under 5:22. |
| Short frames on every link at once | The classifier takes one lookup per core cycle and admission one end record per core cycle for all nine ingress ports together. Runts and frames that end within their FCS can start 16 bytes (12.8 ns) apart on a link, and a sustained run of them on all eight links at once brings 1.09 frames per core cycle, so the receive FIFOs fill and frames are cut or dropped. A probe simulation with such frames alone on every link lost frames. The receive rule of XGMII receive has no exception for it, and no test runs that load. `runt_chain_long` loads three links this way. |
| Lower classes through chains of sets | While the schedule runs, lower classes wait while the cycle position is invalid and through the seek after it (specified), so an unbroken chain of time sets, steps or `CYCLE_LEN` writes keeps RC and BE frames in the buffer for as long as it lasts. In the receive chain tests, whose links receive at the smallest gap and so faster than an egress port sends, BE residence reached 26 us over chains of 10.4 us, far below the buffer thresholds. A chain of tens of microseconds at full load would fill the shares of the ingress ports and refuse frames at buffer admission. No test runs one. |
| Time sets in quick succession | The specification does not say what a `TIME_SET_HI` write does when it follows another within the 8 core cycles it takes to apply, gives no lower bound for `CYCLE_LEN` while the schedule is stopped, and gives no reference cycle for the end of the retire interval. The burst tests check only the effect of the last set and keep their frames clear of the others. |
| Silicon build tests | `make test-macros` runs four top-level tests on the silicon build. Tests that load a counter row by hierarchical path (such as `counter_carry`) reach only the flop array and cannot run on it. |
| RC idle age | The RC rule of Ingress policing makes a stream idle within 10 ms after its `next` has passed but gives no earliest time, so a frame that arrived early, before `next - rc_jitter`, and is judged after `next` could read as idle and conform. The design marks a stream idle only 2^23 ns (8.4 ms) or more after `next`, longer than any admission delay, so such a frame does not conform. The bench `rc_stress` accepts every verdict that the written rule allows. |
| `INCREMENT_NS` strobes | A write of `INCREMENT_NS` applies the increment whatever its strobes, which the register map does not state. |

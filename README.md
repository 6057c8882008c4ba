# Hinge-TTE

Hinge-TTE is an eight-port 10 Gb/s Ethernet switch block for a time-triggered
network, written in SystemVerilog for a 575 MHz core clock in ASAP7. Frames are
stored and forwarded through a shared 512 KiB cell buffer protected by SECDED,
classified by exact match on destination address and VLAN ID, policed at
admission, and sent from per-port RC and BE queues. The block is configured
through AXI4-Lite and exchanges management frames with a host over
AXI4-Stream.

```
 XGMII rx[8] --> MAC rx --gray FIFO--> ingress port[9] --> classifier --> stream table
 host AXI-S in ------------------------^     |  beats          |
                                             v                 v
                                     buffer manager <---- admission (policer, enqueue)
                                     (cells, links,            |
                                      free lists, refcounts)   v
                                             ^            queue manager (RC/BE FIFOs, TT slots)
                                             |                 |
 XGMII tx[8] <-- MAC tx <--gray FIFO-- egress port[9] <-- dispatcher[9] <-- time base
 host AXI-S out <--------------------------^
 AXI4-Lite <--> management (registers, indirect tables, counters, ECC logs, interrupts)
```

## Features

- Eight XGMII ports (64-bit data, 8 control bits, single data rate) with
  start on lane 0 or 4, FCS check and generation, runt, oversize and code
  error detection, deficit idle count, 3.2 ns ingress and egress timestamps,
  and gray-pointer FIFOs whose two sides restart together after a reset of
  either clock domain.
- AXI4-Stream host input and output, 64 bits, with padding of short frames.
- Two-way cuckoo classifier, 2 x 512 buckets of four entries, one lookup per
  core cycle, with an insertion engine that moves up to 16 entries while
  lookups continue and refuses a full-table insertion without side effects.
- Admission pipeline: receive status, stream validity, TT window, length and
  synchronization checks, RC policing by virtual scheduling, per-port BE
  token buckets and buffer admission per port and class, every drop counted.
- Buffer of 8,192 cells of 64 bytes with four free lists, duplicated SECDED
  cell links repaired from each other, reference counts for up to nine
  destinations and per port and class reserved shares and shared thresholds.
- Two RC and six BE queues per port with SECDED queue links, strict priority
  with deficit round robin on the two lowest classes, and a wire projection
  that bounds every launch.
- Time base with 64.32 ns synchronized time in carry-save form, continuous
  time, cluster cycles and a time bridge to every clock domain.
- AXI4-Lite registers, indirect table access with read-back, 64-bit counters
  per port, reason and stream, ECC logs with error injection, and a level
  interrupt. The register map is in `sw/hg_regs.h`.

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
Debian, scapy from PyPI) and runs `make ci`, which is `make lint elab test
mutants`. On an 8-core machine it took about 21 minutes, most of it in the
mutant runs.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `hg_top` |
| `make elab` | Yosys reads the design and rejects latches, loops and bad nets |
| `make test` | Unit testbenches and every top-level test |
| `make formal` | SymbiYosys proofs |
| `make mutants` | Planted one-line faults, each run against its test |

## Measured results

Figures come from `make test` on seed 1 (the results line of each named test)
and from `make synth-unit` at the slow corner. Targets are the requirements'.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Best-effort loss at full load, random 64 to 1,518-byte frames | none lost | 0 of 1,734 frames lost, 9.69 to 9.80 Gb/s per port | `make test-throughput_random` |
| Best-effort loss at full load, 64 and 9,216-byte mix | none lost | 0 of 512 frames lost, 9.84 to 9.97 Gb/s per port | `make test-throughput_mix` |
| 64-byte frames on all eight ports | line rate | 14.865 to 14.881 Mframes/s per port, none lost | `make test-line_rate_64` |
| 69-byte frames on all eight ports | line rate | 14.029 to 14.046 Mframes/s per port, none lost | `make test-line_rate_69` |
| Ingress timestamp error, links drifting by ppm | within 5.2 ns | -5.22 to -2.92 ns | `make test-timestamps` |
| TT dispatch accuracy | within 6.4 ns | not measured, TT dispatch not built | none |
| Synchronization to the masters' midpoint | within 20 ns | not measured, synchronization not built | none |
| Reconfiguration, 20 commits under load | no TT frame lost | not measured, reconfiguration not built | none |
| Core clock, post-synthesis, per unit | 575 MHz | see the timing table below | `make synth-unit UNIT=...` |
| Planted one-line faults caught | 30, at most two waived | 26 killed, 1 proved equivalent by eqy, 3 waived | `make mutants` |

Worst setup slack at the slow corner after synthesis and pre-placement
buffering, per unit (`make synth-unit UNIT=<unit>`). The slack of a unit
alone includes its ports at 20% of the period each way. The full design has not
been synthesized as a whole (`make synth`), and no layout has been run.

| Unit | Cells, or the size run | Worst slack (ps) |
|---|---|---|
| hg_dispatch | 5,963 | 144 |
| hg_time_base | 13,641 | 437 |
| hg_egress_port | 10,536 | 743 |
| hg_ingress_port | 31,874 | 616 |
| hg_policer | 27,731 | 52 |
| hg_queue_manager | 165,713 | 483 |
| hg_mgmt | 71,789 | 438 |
| hg_mac | 72,416 | 936 |
| hg_classifier | full size | 588 |
| hg_buffer_manager | at 512 cells | 165 |

## Known issues

| Item | Reason |
|---|---|
| Time-triggered dispatch (dispatch tables, guard bands, TT slot service) | Not built yet. TT frames are admitted into their slots but no dispatcher sends them. The dispatch accuracy target is not measured. |
| Synchronization to sync masters and the transparent clock | Not built yet. With `SYNC_ENABLE` set the time base never reports synchronized, so TT frames are dropped as `TT_UNSYNC`. Sync frames are forwarded without correction. The synchronization target is not measured. |
| Reconfiguration controller and validator | Not built yet. The active bank is chosen by register only. The reconfiguration target is not measured. |
| TT target cycle | Admission targets the cycle after arrival until the validator rules exist. |
| Proofs of epoch atomicity, no lower-class overlap of a TT slot and TT frames sent in their slot | Not written, because the units they cover are not built. |
| `make coverage` | Not built yet. |
| `make synth` on the whole design and `make pnr` | Not run. Units were synthesized one at a time; the buffer manager only at 512 cells. |
| Buffer manager timing at full size | Synthesized at 512 cells only, where its logic is the same but the RAM buffer trees and the reference-count macro read are smaller. |
| Bounded proofs | The buffer conservation check reaches depth 29 (about 12 cycles after the initialization sweep) and the cuckoo check depth 32 with 16 key values. Neither is a full proof. |
| Queue link double-bit errors | The discarded frames' cells and their admission charge are lost until the next core reset and are not included in `LOST_CELLS`, because the buffer cannot know them. Other copies of a multicast frame in the discarded queue keep its cells too. |
| Correctable cell-link errors | Corrected on read but not written back. |
| Ingress timestamp bound | The measured error reaches -5.22 ns against the 5.2 ns bound, within the test's allowance of one core cycle for reading the time. |
| Area | The ingress ports keep per-frame FIFOs and time snapshots in flops (about 50,000 flops for nine ports), and the queue manager maps onto about 1,100 register-file macros. Neither has been optimized. |
| Host input | `tkeep` must be contiguous from byte 0 with a non-empty last beat. This is asserted, not handled. |
| Transmit underrun | Asserted never to happen. If it did, the frame would end with an error character but be counted as `SENT`. |
| Mutants | Three survivors are waived with reasons in `dv/mutants/mutants.tsv`, one more than the requirements allow. M05 and M06 are believed equivalent but eqy cannot prove them, and M17 still needs a test that cuts a frame in its last beat. |
| File size | `hg_egress_port.sv` and `hg_regfile.sv` are longer than the 600-line guide. |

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

`bash .ci/run` installs what the flow needs (tshark from Debian, scapy from
PyPI) and runs `make ci`, which is `make lint elab test mutants`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `hg_top` |
| `make elab` | Yosys reads the design and rejects latches, loops and bad nets |
| `make test` | Unit testbenches and every top-level test |
| `make formal` | SymbiYosys proofs |
| `make mutants` | Planted one-line faults, each run against its test |

## Measured results

## Known issues

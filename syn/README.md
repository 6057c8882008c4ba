# Synthesis and layout

The design is built with the stock OpenROAD flow scripts on the ASAP7 PDK.
One configuration (`config.mk`) and one constraint file (`constraint.sdc`)
serve the whole design and every unit. The make variable `UNIT` selects the
top module: left empty it is `hg_top`, otherwise it names a unit module such
as `hg_policer`. The flow is found through `FLOW_HOME` (default
`/opt/orfs/flow`).

| Target | What it does | Results |
|---|---|---|
| `make synth` | synthesizes `hg_top` at full size and times the netlist at both corners | `build/syn/hg_top/` |
| `make synth-unit UNIT=hg_policer` | the same for one unit as top | `build/syn/<unit>/` |
| `make pnr` | lays out each unit of `PNR_UNITS` in turn and checks the result (see Layout) | `build/syn/pnr/<unit>/` |
| `make pnr-unit UNIT=hg_mac` | the same for one unit | `build/syn/pnr/<unit>/` |
| `make gl-synth` | synthesizes `hg_top` at the reduced sizes of the gate-level tests | `build/syn/gl/` |
| `make gl` | runs `make gl-reset` and `make gl-forwarding` on that netlist in Icarus Verilog (see Gate-level simulation) | `build/gl/` |
| `make gl-rtl` | runs the gate-level testbench on the RTL at the same sizes in Verilator | `build/gl/rtl_reset.log`, `build/gl/rtl.log` |

The timing summary of a run is `reports/asap7/<top>/base/hg_timing_synth.rpt`
below the result folder (`hg_timing_final.rpt` after layout). It gives the
worst setup and hold slack at each corner, the worst register-to-register
path at the slow corner and the detailed worst paths. After synthesis each
figure is given twice, for the netlist as written and after pre-placement
buffering (`repair_design -pre_placement`), because synthesis does not
buffer nets that fan out to many macro pins. `NUM_CORES` defaults to 4.

## Flow settings

| Setting | Value | Reason |
|---|---|---|
| `SYNTH_HDL_FRONTEND` | `slang` | the RTL is SystemVerilog with packages and packed structs |
| `SYNTH_ARGS` | `-noabc` | skips the generic ABC pass inside `synth`; the flow maps with its own timing-driven ABC run afterwards |
| `ADDER_MAP_FILE` | empty | adders are left to ABC instead of the full-adder cells |
| `CORNER`, `CORNERS` | `WC`, `WC BC` | slow corner for synthesis, both corners for timing |
| `VERILOG_DEFINES` | `-D HG_RAM_MACROS` | maps large RAMs onto register file macros |
| `GDS_ALLOW_EMPTY` | `fake.*` | the macros have no layout |
| `MACRO_PLACE_HALO` | `2 2`, in `hg_mac` `8 4` | room for the router to fan out the pins of the register files (see Layout) |
| `CORE_UTILIZATION`, `PLACE_DENSITY` | 40, 0.55, in `hg_mac` 20, 0.45 | the halos take about 40 % of the `hg_mac` core |
| `DETAILED_ROUTE_END_ITERATION` | 30 | detailed routing ends with a violation count instead of running on |

`-noabc` was compared with the default on a probe of a registered 32-bit
add, a 16x16 multiply and a 32-bit signed compare. Skipping the generic
pass gave more setup slack on all three (608, 531 and 998 ps against 510,
344 and 849 ps at the slow corner). With the platform's full-adder map the
32-bit add was faster (1,133 ps of slack) but the multiply slower
(438 ps), so the map is left empty, which matches the timing budgets of the
RTL (about 1.1 ns for a 32-bit add at the slow corner).

## Constraints

| Clock | Port | Period |
|---|---|---|
| `core` | `clk_core_i` (units: `clk_i`) | 1,739 ps (575 MHz) |
| `tx` | `clk_tx_i` | 6,400 ps (156.25 MHz) |
| `rx0` to `rx7` | `clk_rx_i[n]` (MAC unit: `clk_rx_i`) | 6,400 ps each |

Every crossing between clocks is a gray-coded pointer or count, the input
of an `hg_sync_cell`, or the clear of an `hg_pulse_sync` toggle. Crossing
paths are limited to the shorter period of their two clocks, counting the
data path only, so the bits of a gray code reach the synchronizer within one
sampling period of each other. A crossing that bypasses the synchronizers is
not found by this limit.

Every port other than a clock gets a minimum and a maximum input or output
delay against the clock of its own domain. XGMII receive ports, `rst_rx_ni` and
`rx_count_gray_o` belong to the receive clock of their port, XGMII transmit
ports, `tx_count_i` and `rst_tx_ni` to the transmit clock, and all other
ports to the core clock.

| Delay | Fraction of the period |
|---|---|
| input, maximum | 0.20 |
| input, minimum | 0.03 |
| output, maximum | 0.20 |
| output, minimum | -0.01 |

The AXI4-Lite and AXI4-Stream ports and every XGMII pin are covered this
way, and `check_setup` in each timing report lists any port left without a
delay.

Timing exceptions:

| Exception | Reason |
|---|---|
| `set_max_delay -ignore_clock_latency` between every pair of clocks, at the shorter period | crossings are gray coded or synchronized, and the limit bounds the skew of a gray code |
| `set_false_path -hold` between every pair of clocks | the capture edge has no fixed relation to the launch edge |
| `set_false_path -from` the reset ports of `hg_top` | the raw resets only clear the flops of `hg_reset_sync`, whose release is taken again in the reset's own domain |

A unit's reset input comes from a reset synchronizer, so it is timed like
data once the flow times recovery and removal.

Before placement the reset nets are unbuffered and have the fanout of a
whole unit, so only data pins are timed. `constraint.sdc` sets the OpenSTA
variable `sta_recovery_removal_checks_enabled` to 0, which turns recovery
and removal checks off wherever the file itself is read (synthesis and the
post-synthesis reports). Asynchronous clear-to-output arcs are off by
default in OpenSTA, so the reset nets do not reach data paths either. The
flow writes its own copy of the constraints at the end of synthesis without
the variable, so floorplan and later stages check recovery and removal on
the buffered reset trees.

## RAMs

`rtl/common/hg_ram_1r1w.sv` keeps its behavioral model for simulation,
elaboration and the proofs. With `HG_RAM_MACROS` defined, which only the
layout flow does, a RAM of more than 4,096 bits is built from the ASAP7
register files, which are 1R1W with a bit write mask. RAMs of 4,096 bits or
less stay in flops. The wrapper picks the macro that gives the least total
macro area, tiles it in depth and width, and packs narrow words several to a
macro line through the write mask. A registered tile and lane select picks
the output, so the read latency stays one cycle.

The tile select is held one-hot, and every 32 bits of the macro line have
their own copy of it, which drive an and-or over the tile rows. Each copy
is an `hg_replica_reg`, a register module marked `keep_hierarchy`, because
Yosys otherwise merges registers with equal inputs back into one. With a
single select the stream counter RAM of `hg_mgmt` (4,096 x 192 bits on 32 x 3
`fakeregfile_128x64`) had one register driving the whole 192-bit
multiplexer tree, and pre-placement buffering built a chain of 49 buffers on
it in `hg_top`, which failed setup by 336 ps. With the copies, no select
register drives more than 32 multiplexer inputs. The change was checked with
`make synth-unit UNIT=hg_mgmt` (see the README's timing table) and by a
simulation, outside the test suite, of the mapped wrapper with the models
below against the behavioral one at four sizes. `make synth` of the whole
design was not run again after it.

`rtl/common/hg_ram_2clk.sv` is the same wrapper with a write clock and a read
clock. The register files time their write pins against `wclk` and their read
pins and output against `rclk`, so the macros take the two clocks directly.
Its parameter `MAX_FLOP_BITS` (4,096 unless set) is the largest array kept in
flops. It does not pack narrow words. It holds the storage of the gray-pointer
FIFOs (`hg_async_fifo`, 64 words of 89 bits, four `fakeregfile_32x46` each)
and, on one clock with `MAX_FLOP_BITS` at 0, the ingress ports' per-frame
FIFOs of 1,024 bits or more (`hg_ingress_fifo`). Below that size an ingress
FIFO stays in flops, because the RAM form adds a read register and a bypass
register of one word each.

| Figure | Flops | RAM wrappers |
|---|---|---|
| `hg_mac`, cells | 72,560 | 9,331 |
| `hg_mac`, area (um2) | 9,822 | 1,956 |
| `hg_ingress_port` (MAC port), cells | 31,874 | 19,523 |
| `hg_ingress_port` (MAC port), area (um2) | 5,328 | 4,369 |

The `hg_ingress_port` figures are for the port as it was before its
synchronization fields were added. The RAM column was measured with an
earlier form of the change that differed only in the RAM's read enable.

| Macro | Words x bits | Area (um2) |
|---|---|---|
| `fakeregfile_128x64` | 128 x 64 | 275.2 |
| `fakeregfile_64x64` | 64 x 64 | 229.3 |
| `fakeregfile_32x46` | 32 x 46 | 82.4 |

The PDK ships no simulation models of these macros. `models/` holds
behavioral models for simulating a mapped wrapper or a synthesized netlist.
They assume that read data holds while `ren_in` is low, that the write mask
is active high, and that a read of the line being written returns the old
line. Those three points are not given by the liberty view.

The one-port `fakeram7` macros are not used, because a 1R1W RAM cannot be
built from them without stalls.

## Layout

`make pnr` takes each unit of `PNR_UNITS` through the complete flow
(floorplan, placement, clock tree, routing and fill) from the same
configuration and constraints, one unit at a time. It then times the routed
unit with its extracted parasitics at both corners and propagated clocks
(`timing.tcl` with `HG_FINAL=1`, report `hg_timing_final.rpt`) and runs
`check_layout.py` on the flow's reports. The target fails when any unit
fails. The whole design, even at reduced sizes, is too large to route here
(see Limits), so the units are laid out alone at their production sizes.

`check_layout.py` fails a unit on any of the following:

| Miss | Read from |
|---|---|
| the flow did not finish | `results/.../6_final.odb` |
| a router DRC violation | `reports/.../5_route_drc.rpt` |
| an unrouted signal net (two or more pins and no wire) | `hg_timing_final.rpt` |
| negative setup or hold slack at either corner | `hg_timing_final.rpt` |
| a clock at a period other than 1,739 ps (core) or 6,400 ps (XGMII) | `hg_timing_final.rpt` |
| a port or register without a delay or a clock | `check_setup` in `hg_timing_final.rpt` |

Hold is repaired by the flow after clock tree synthesis and again after
global routing, so flops that drive an output port directly meet the ports'
minimum output delay only after layout. In every unit run so far no hold
violation was left after clock tree synthesis, output ports included. At
the output ports of the routed `hg_mac` the worst hold slack at the fast
corner is +89.9 ps (`rx_count_gray_o`), +91.2 ps (`xgmii_txd_o`) and
+141.1 ps (`tx_sent_o`) for the receive, transmit and core clocks, because
the clock latency inside the unit (about 150 ps) adds to the arrival time.

The pins of `fakeregfile_32x46` all lie on its left edge, on M4 at every
other track (0.096 um apart), and the router reaches them only along M4
from that edge, with no via access point. The halo of 8 um keeps cells out
of the strip in front of the pins, where each wire turns up to M5. In
`hg_mac` the macro placer puts the two columns of the receive FIFO pin edge
to pin edge with a 16 um channel between them, and the four macros of the
transmit FIFO in one column facing the core. With a halo of 2 um and 40 %
utilization an earlier run of `hg_mac` spent about 2 h 40 min in detailed
routing without converging and was stopped. Its cause was not found,
because its logs were lost.

Clock tree synthesis builds a separate tree for the macro clock pins and
clusters up to four macros within 50 um on one buffer. In `hg_mac` the
write clock of a transmit FIFO macro arrives about 70 ps after the clock of
the flops that drive its write pins (111 ps of wire after the last buffer
and 262 ps of slew at the fast corner). With the macro's hold time of 50 ps
the write pins failed hold by up to 219 ps after clock tree synthesis, and
`repair_timing` placed 1,637 hold buffers in front of the macros. A smaller
macro cluster (`clock_tree_synthesis -macro_clustering_size`) has not been
tried.

Port delays count from the ideal clock edge at the port, while the flops of
a unit see the propagated clock, 200 ps to 370 ps later. An input that goes
straight to a flop therefore needs about that much delay for hold. These
are the worst hold endpoints of `hg_time_base` (-179 ps before repair) and
`hg_dispatch` (-320 ps), which received 2,781 and 3,959 hold buffers.

### Results

`hg_mac` ran with the settings of `config.mk`. `hg_time_base` and
`hg_dispatch` ran with the same settings except the limit on detailed
routing iterations, which was added afterwards (`hg_time_base` needed
four). The first run of `hg_dispatch` was stopped by the kernel for lack of
memory in detailed routing and was resumed from its global routing result.
Cells include tap cells and exclude fill, and the area is that of the
cells and macros.

| Command | Cells | Area (um2) | Routing | Router DRC | WC setup (ps) | BC hold (ps) | Result |
|---|---|---|---|---|---|---|---|
| `make pnr-unit UNIT=hg_time_base` | 21,242 | 2,721 | 20,632 nets, none unrouted | 0 | +271.2 | +18.5 | pass |
| `make pnr-unit UNIT=hg_mac` | 14,700 | 2,413 | 12,709 nets, none unrouted | 0 | +728.9 | +10.3 | pass |
| `make pnr-unit UNIT=hg_dispatch` | 31,469 | 8,440 | detailed routing stopped by the kernel for lack of memory | | +2.1 after global routing | +16.5 after global routing | not finished |

At the other two checks `hg_time_base` has +48.5 ps (hold, slow corner)
and +1,054.2 ps (setup, fast corner), and `hg_mac` has +51.9 ps and
+998.6 ps. `check_setup` lists no port or register without a constraint in
either unit. The worst setup path of `hg_time_base` is internal, from
`cycle_ns_q` to `cycle_num_q`, and that of `hg_mac` ends at an output port
(`rx_word_o`). The worst hold path of `hg_mac` ends at a write pin of a
receive FIFO macro. The figures after global routing are
the flow's own, the worst over both corners with estimated parasitics.

The runs shared a machine of 8 cores and 24 GB with other synthesis and
simulation jobs, at load averages between 7 and 25, so the wall-clock
times below are only a rough guide.

| Stage | `hg_time_base` | `hg_mac` | `hg_dispatch` |
|---|---|---|---|
| synthesis | 1:08 | 1:25 | 1:42 |
| floorplan and macro placement | 1:06 | 7:24 | 16:13 |
| placement | 9:46 | 3:28 | 30:15 |
| clock tree | 4:07 | 1:08 | 8:47 |
| global routing | 33:40 | 6:21 | 36:11 |
| detailed routing | 1:19:47 | 1:19:27 (third run) | stopped after 21:15 |
| fill, final report and timing | 3:35 | 3:43 | |
| total | 2:12:32 | 2:53:49, including the two stopped runs | |

Detailed routing takes far more memory than any other stage. It peaked at
5.8 GB for `hg_time_base` and 6.1 GB for `hg_mac`, and `hg_dispatch` was
stopped at 7.9 GB. One thread instead of two saved little (5.4 GB for
`hg_mac`). The flow resumes at the first stage without a result, so a
stopped run can be restarted with the same command.

Detailed routing of `hg_mac` was stopped by the kernel for lack of memory
twice, after 20:43 and 41:43, and was restarted from the global routing
result each time, the second time with `NUM_CORES=1`. The first iteration
takes 18 min to 24 min and leaves 2,183 violations, most of them end-of-line
keep-out and spacing on M2. The third run then went to 225, 135, 3 and 0
violations in four more iterations (33, 11, 6 and 0.2 min).

## Gate-level simulation

`make gl-synth` synthesizes `hg_top` through the same flow at the sizes of
`GL_SIZES` (two MAC ports, 512 cells, 16 streams, 8 buckets and 16 dispatch
entries) into `build/syn/gl/`. The netlist has 607,393 cells (111,232 um2),
of which 108,595 are flops and 129 register-file macros, and the synthesis
took 1 h 56 min (43 CPU minutes) on a loaded machine. The simulation targets
never start a synthesis. They fail when the netlist is missing and warn
when an RTL file is newer than it.

The netlist is simulated in Icarus Verilog with the PDK's cell models
(`*RVT*.v` and `empty.v`) and the register-file models of `models/`. The
simulation has no delays, and every flop and macro line starts at X.

| Target | What it runs | Log |
|---|---|---|
| `make gl-reset` | the netlist through reset release and initialization | `build/gl/gl_reset.log` |
| `make gl-forwarding` | the forwarding test on the netlist | `build/gl/gl_forwarding.log` |
| `make gl` | both of the above, sharing one Icarus build | as above |
| `make gl-rtl` | both tests on the RTL in Verilator | `build/gl/rtl_reset.log`, `build/gl/rtl.log` |

The top-level testbench assumes eight ports and uses classes and queues, so
the netlist runs a testbench of its own, `dv/gl/hg_gl_tb.sv`. It releases
every reset together, polls `STATUS` until `READY` and reads `ID`. With
`+reset_only` (`make gl-reset`) it stops 100 core cycles later. Otherwise it
writes two streams and their keys through AXI4-Lite and sends five frames
between the two ports and one frame with an unknown address. Every frame on
the XGMII transmit pins is compared with bytes and an FCS computed in the
testbench, and between frames every transmit lane must carry an idle or
error character. It then waits 500 core cycles for stray frames.

From the release of reset onwards both tests fail on an unknown value on
any of these outputs:

| Outputs | Sampled |
|---|---|
| `host_in_tready_o`, `host_out_tvalid_o` | every core cycle |
| `s_axil_awready_o`, `s_axil_wready_o`, `s_axil_arready_o`, `s_axil_bvalid_o`, `s_axil_rvalid_o` | every core cycle |
| `s_axil_bresp_o`, `s_axil_rresp_o`, also while their valid is low | every core cycle |
| `irq_o` | every core cycle |
| `xgmii_txc_o`, every lane of both ports | every transmit clock |

The XGMII transmit pins come from flops without a reset (`txd_q` and
`txc_q` of `hg_mac_tx`), which load error characters on every transmit
clock edge while the port is not running. They are unknown from the start
of the simulation up to the first transmit clock edge, even with
`rst_tx_ni` low, and are checked only after its release.

Each run is bounded twice. The testbench fails at core cycle 8,000, after
20 errors, or when the frames have not arrived 3,000 core cycles after they
were queued. `GL_RESET_TIMEOUT` and `GL_FORWARDING_TIMEOUT` (1,800 and
3,600 s) limit the wall time of each run, and a time-out is written to the
log and fails the target. A line with the core cycle and the simulated time
is printed every `GL_PROGRESS` core cycles (50), so a slow run can be told
apart from a hang.

### Results

Both netlist targets pass on the netlist above, run alone and again side by
side as `make -j2 gl` (506 and 1,131 s). The Icarus build took 88 s with a
peak of 7.3 GB, and each simulation holds 2.7 GB. Core cycles are counted
from time zero, and reset is released at core cycle 23.

| Target | Core cycles | Result | Wall time, run alone |
|---|---|---|---|
| `make gl-reset` | 646 | `READY` at core cycle 542, `ID` read back, every control output known | 372 s |
| `make gl-forwarding` | 1,660 | 5 of 5 frames match their bytes and FCS, the unknown-address frame dropped, no unknown control output | 852 s |
| `make gl-rtl` | 646 and 1,660 | both pass, `READY` at the same core cycle | under 1 s each |

### Choice of simulator

Icarus was chosen over Verilator after the measurements below. Verilator
5.052 builds the cell models, UDP tables included, and ignores their
specify blocks. It is two-state, so it cannot start the netlist from X, and
its C++ build grows with the flat netlist. The `hg_mac` probes ran random
data on every receive lane and transmit word, which toggles more of the
logic than the forwarding test does.

| Netlist | Cells | Simulator | Build | Core cycles per CPU second |
|---|---|---|---|---|
| `hg_mac` | 9,283 | Icarus 13 | 2 s | 290 |
| 8 x `hg_mac`, flattened | 74,264 | Icarus 13 | 7 s, 0.8 GB | 23 |
| 8 x `hg_mac`, flattened | 74,264 | Verilator, C++ at `-Os` | 29 CPU minutes, 1.9 GB | 770 |
| 8 x `hg_mac`, flattened | 74,264 | Verilator, C++ at `-O0` | 6 CPU minutes, 1.9 GB | 106 |
| reduced `hg_top`, forwarding test | 607,393 | Icarus 13 | 88 s, 7.3 GB | 2.0 |

Scaled by cell count, a Verilator build of the reduced `hg_top` would take
some 15 GB of memory and four CPU hours at `-Os`, which the shared machine
cannot spare. No Verilator build of it was tried.

## Limits

The whole design is far above 40,000 cells, and most of it does not shrink
with the size parameters (an ingress port alone is about 29,000 cells), so
`hg_top` is not laid out even at the reduced sizes of `make gl-synth`. About 30,000
cells route in an hour on an unloaded machine, and 60,000 cells need about
18 GB, so `PNR_UNITS` holds the MAC, the time base and a dispatcher, the
smallest units that cover the XGMII clocks, the crossings and the
register-file macros.

`make pnr` has not yet passed over all three units (see the layout results).

# Synthesis and layout

The design is built with the stock OpenROAD flow scripts (`FLOW_HOME`,
default `/opt/orfs/flow`) on the ASAP7 PDK from `config.mk` and
`constraint.sdc`, in `build/syn/`. `UNIT` names the top module, `hg_top` when
empty. `timing.tcl` times the netlist after synthesis, again after
`repair_design -pre_placement` because synthesis leaves the nets to many
macro pins unbuffered, and the routed design with extracted parasitics and
propagated clocks. `check_layout.py` reads the layout reports.

## Flow settings

| Setting | Value | Reason |
|---|---|---|
| `SYNTH_HDL_FRONTEND` | `slang` | the RTL uses packages and packed structs |
| `SYNTH_ARGS`, `ABC_CLOCK_PERIOD_IN_PS` | `-noabc`, 1739 | the flow's ABC run, timed at the core period, maps the design, and the generic pass before it cost setup slack |
| `ADDER_MAP_FILE` | empty | the full-adder map made multipliers slower |
| `VERILOG_DEFINES` | `-D HG_RAM_MACROS` | large RAMs are built from register files |
| `ADDITIONAL_LEFS`, `ADDITIONAL_LIBS`, `GDS_ALLOW_EMPTY` | the three `fakeregfile` views, `fake.*` | the macros behind `hg_ram_1r1w` and `hg_ram_2clk`, which have no layout view |
| `CORNER`, `CORNERS` | `WC`, `WC BC` | synthesis at the slow corner, timing at both |
| `CORE_UTILIZATION`, `PLACE_DENSITY`, `MACRO_PLACE_HALO`, `CORE_ASPECT_RATIO`, `CORE_MARGIN` | 40, 0.55, `2 2`, 1, 2 | every unit without its own |
| the first three in `hg_mac`, `hg_ingress_port`, `hg_policer` | 20, 0.45, `8 4` | the macro pins lie on one edge, so each macro keeps 8 um free for the router to fan them out |
| `MACRO_PLACE_HALO` in `hg_egress_lane` | `8 4` | at the general settings detailed routing ended with one end-of-line spacing violation on M4 between two read data pins of its entry table, and at the lower utilization of the three units above its detailed routing outgrew the machine's 23 GB |
| `CORE_UTILIZATION` in `hg_mgmt` | 30 | its 5,745 pins need about 550 um of die edge at the pin placer's spacing |
| `DETAIL_PLACEMENT_ARGS` in `hg_classifier` | `-max_displacement {2000 400}` | cells that global placement leaves inside the field of 232 register files are further from a free row than the default move limit |
| `HOLD_SLACK_MARGIN` in `hg_mac` | 20 ps | its XGMII and gray count outputs come straight from flops, and routing takes back the few ps that hold repair leaves |
| `HOLD_SLACK_MARGIN` in `hg_ingress_port` | 40 ps | the gated read clocks of its staging RAM arrive about 250 ps before the flop clocks, and without a margin the short paths from the macros into flops failed hold by 19.4 ps at the slow corner after routing |
| `TNS_END_PERCENT` | 100 | timing repair works on every failing endpoint |
| `DETAILED_ROUTE_END_ITERATION` | 30 | routing ends with a violation count, which fails the check, rather than iterating on stubborn tiles |

## Constraints

| Clock | Port | Period (ps) |
|---|---|---|
| `core` | `clk_core_i`, in a unit `clk_i` | 1,739 |
| `tx` | `clk_tx_i` | 6,400 |
| `rx0` to `rx7` | `clk_rx_i[n]`, in `hg_mac` `clk_rx_i` | 6,400 |

Every other port has a maximum input or output delay of 20 % of its clock's
period and a minimum of 3 % (inputs) or -1 % (outputs), counted from the
clock's arrival at a flop of the block, because the flops beyond the ports
hang on the same balanced tree. The XGMII receive pins, `rst_rx_ni` and
`rx_count_gray_o` belong to the receive clock of their port, the XGMII
transmit pins, `tx_count_i` and `rst_tx_ni` to the transmit clock, and every
other port to the core clock.

| Exception | Reason |
|---|---|
| `set_max_delay -ignore_clock_latency` at the shorter period, between every pair of clocks | every crossing is a gray code, an `hg_sync_cell` input or an `hg_pulse_sync` toggle clear, and the bits of a gray code must arrive within one sampling period |
| `set_false_path -hold` between every pair of clocks | the capture edge has no fixed relation to the launch edge |
| `set_false_path` from the reset ports of `hg_top` | they clear only the flops of `hg_reset_sync`, whose release is retimed |
| `sta_recovery_removal_checks_enabled` 0 while synthesizing | reset trees are unbuffered before placement, and the flow's copy of the constraints times them again from floorplan on |

## RAMs

Under `HG_RAM_MACROS`, which this flow, `make lint`, `make elab` and
`make test-macros` define, `hg_ram_1r1w` builds a RAM of more than 4,096 bits
from the macro kind of least total area and keeps smaller ones in flops.
Narrow words are packed a power of two to a line and written through the bit
mask. The registered row select is copied per 32 output bits in a kept
`hg_replica_reg`, because one copy becomes a long buffer chain. `hg_ram_2clk`
maps the same way without packing, for `hg_async_fifo` storage above 4,096
bits and ingress FIFOs from 1,024 bits.

Each tile row of macros takes its read clock from an integrated clock gate
(`ICGx1_ASAP7_75t_R`) enabled by the row's read enable, so a macro sees a
read clock edge only when it reads and keeps its read data until its next
read. The row, lane and tile selects load only on a read. The output
therefore changes only after a read and never depends on what a macro drives
while its read port is disabled, and only the row and lane selects lie
between the macro pins and the output. The platform lists `ICG*` among its `DONT_USE_CELLS`,
which keeps the mapper and the resizer from choosing a clock gate but leaves
the instantiated ones in place. Static timing checks each gate's enable
against the rising clock edge as a clock gating check.

`make lint` and the simulations of the silicon build read a behavioral model
of the gate from `models/cells/`, a latch open while the clock is low
followed by an AND gate, and `make elab` reads it as a black box. The gated clock rises in the
same time step as the clock it gates, before any flop output changes, so a
macro samples its read inputs as a flop would. The gate-level simulation
uses the library's own model from the platform instead.

| Macro | Words x bits | Outline (um) | Area (um2) |
|---|---|---|---|
| `fakeregfile_128x64` | 128 x 64 | 8.36 x 33.6 | 275.2 |
| `fakeregfile_64x64` | 64 x 64 | 8.36 x 28.0 | 229.3 |
| `fakeregfile_32x46` | 32 x 46 | 6.08 x 16.8 | 82.4 |

The PDK's views have signal pins on M4 at every other track along one edge, a
liberty view without a logic function at one typical condition (0.7 V, 25 °C)
used at both corners, 218 ps from clock to read data and 50 ps of setup and
hold, and no GDS. Their Verilog models cannot be used, so `models/` holds
behavioral models without delays. Like the PDK's models, they drive unknown
read data after a read clock edge with `ren_in` low (X in Icarus Verilog,
random data in Verilator, which would turn an X into one constant for the
whole run). They read an active-high write mask and return the old line on a
read of the line being written. Every simulation of the silicon build uses
them.

## Layout

`make pnr-unit UNIT=` lays out one unit and `make pnr` every unit of `hg_top`
but the reset synchronizers and the transmit cycle counter. A unit past
40,000 cells is laid out at the reduced sizes of `config.mk`
(`LAYOUT_PARAMS_<unit>`), given in the layout table below. Streams stay at 64
because at 32 the slot tables fall back from register files to flops.
`hg_egress_lane` is laid out at production size. A unit is synthesized again
only when the packages or its own file change, so its build folder must be
removed after any other change. `check_layout.py` fails a unit when the flow
did not finish, a report is missing, the router reports a DRC violation,
slack is negative at either corner, a clock is off its period, a net of two
or more pins has no wire, or a port or register is unconstrained.

## Results

Setup is at the slow corner and hold at the fast corner. Synthesis figures
are after pre-placement buffering, with cells and area before it and
register files counted as cells. Layout cells include tap cells and exclude
fill.

| `make synth` | Cells | Register files | Clock gates | Area (um2) | Setup (ps) | Hold (ps) |
|---|---|---|---|---|---|---|
| `hg_top` | 1,454,696 | 2,571 | 1,435 | 875,308 | -85.7 | -25.5 |

The whole design was synthesized on the final sources in 2 h 28 min on a
machine shared with the CI run, with a peak of 10.2 GB. Setup at the slow
corner misses by 85.7 ps (total -1,369.8 ps), from `return_repeated_q` of
buffer admission through its return and share sums into
`apply_from_reserved_q`. That endpoint had +92.1 ps in the synthesis before,
on the same buffer sources. The next path misses by 65.5 ps inside the stamp
conversion of ingress port 2. The groups that failed before (total
-69,045.7 ps, worst -94.0 ps from `decode_queue_q[0]` of queue port 2 through
a chain of 16 buffer pairs into the link RAM write data of queue port 8, the
sync unit's record decision at -80.6 ps, the TT slot RAM at -21.5 ps and the
staging room of ingress port 0 at -11.6 ps) were restructured (R7-41 of the
design review). Before the RC policer gained its stage, the whole design
missed by 111.5 ps on the policer's read-modify-write, with the clock-gated
read ports alone by 23.9 ps, and before the wrappers kept a held copy of the
read word by 11.7 ps. Hold fails at the fast corner by 25.5 ps (total
-14,703.8 ps), the figure of the flops that drive output ports directly in
`hg_mac` synthesized alone, with ideal clocks.

| `make synth-unit UNIT=` | Sources | Cells | Register files | Area (um2) | Setup (ps) | Hold (ps) |
|---|---|---|---|---|---|---|
| `hg_mac` | earlier | 9,756 | 8 | 2,039 | +989.1 | -25.5 |
| `hg_time_base` | earlier | 14,018 | 0 | 2,216 | +445.4 | +21.1 |
| `hg_reconfig` | earlier | 21,380 | 16 | 7,409 | +444.1 | +21.1 |
| `hg_queue_port` | current | 33,214 | 64 | 21,864 | +532.9 | +2.2 |
| `hg_sync` | current | 34,533 | 0 | 4,758 | +158.6 | +21.1 |
| `hg_policer` | current | 36,957 | 32 | 13,835 | +205.1 | +21.1 |
| `hg_classifier` | earlier | 37,764 | 232 | 68,903 | +639.1 | +19.0 |
| `hg_egress_lane` | current | 43,525 | 16 | 10,896 | +93.2 | +2.2 |
| `hg_ingress_port` | current | 54,873 | 15 | 9,072 | +350.3 | +2.2 |
| `hg_mgmt` | earlier | 66,318 | 104 | 37,539 | +451.4 | +11.3 |
| `hg_buffer_manager` | earlier | 99,955 | 836 | 242,907 | +142.0 | +1.9 |
| `hg_queue_manager` | earlier | 322,487 | 1,088 | 341,401 | +234.7 | +2.2 |

`hg_ingress_port`, `hg_queue_port`, `hg_sync`, `hg_egress_lane` and
`hg_policer` were synthesized on the final sources. Every other unit was
synthesized alone on sources before the clock-gated read ports of the RAM
wrappers (R7-30 of the design review), the units with register files with
the held copy of the read word that those ports replace, and
`hg_time_base` has no file changed since. In `hg_sync` the worst path is
now a port path, and the worst internal path has +387.8 ps. Every path from its state
RAM's read data ends at the register of the new policer stage (least slack
+1,319.9 ps), and its worst path is the port path from `eof_valid_i` to
`eof_ready_o`, which only the unit's port budgets constrain.
Each unit is timed with the port budgets of the constraints, so a path
between two units is checked only by `make synth`. The hold figure of
`hg_mac` is at flops that drive its output ports directly. `hg_scrubber` and
`hg_host_port` are synthesized only by their layouts.

| `make pnr-unit UNIT=` | Parameters | Sources | Cells | Area (um2) | Nets, unrouted | Router DRC | Setup (ps) | Hold (ps) | Result |
|---|---|---|---|---|---|---|---|---|---|
| `hg_scrubber` | production | current | 827 | 100 | 939, 0 | 0 | +722.5 | +39.5 | pass |
| `hg_host_port` | production | current | 1,516 | 190 | 1,812, 0 | 0 | +893.9 | +40.1 | pass |
| `hg_mac` | production | current | 13,324 | 2,311 | 11,349, 0 | 0 | +875.0 | +9.0 | pass |
| `hg_time_base` | production | current | 18,285 | 2,506 | 17,681, 0 | 0 | +303.3 | +21.0 | pass |
| `hg_reconfig` | production | current | 27,020 | 7,914 | 26,865, 0 | 0 | +107.0 | +17.2 | pass |
| `hg_ingress_port` | production, port 0 | earlier | 48,999 | 8,108 | 44,022, 0 | 0 | +59.0 | +34.9 | pass (detailed routing peaks at 21.5 GB on 5 threads) |
| `hg_sync` | production | current | 39,073 | 5,122 | 39,776, 0 | 0 | +59.4 | +27.4 | pass (detailed routing peaks at 12.4 GB on 3 threads) |
| `hg_policer` | production | earlier | 60,709 before routing | 15,195 | | | -110.5 after global routing | +28.8 after global routing | fails after two attempts: global routing overflowed at the general settings, and detailed routing did not fit in the machine's 23 GB at those of `hg_mac` |
| `hg_classifier` | production | earlier | 79,968 before clock tree synthesis | | | | -540.3 after placement | | fails after two attempts: detailed placement, and with `DETAIL_PLACEMENT_ARGS` the clock tree's legalization, left cells unplaced among its 232 register files |
| `hg_egress_lane` | production, port 0 | current | 56,293 | 11,731 | 51,452, 0 | 0 | +55.3 | +11.2 | pass (detailed routing peaks at 18.2 GB on 4 threads) |
| `hg_buffer_manager` | `CELLS` 512 | earlier | 109,618 after clock tree synthesis | | | | -252.3 after clock tree synthesis | +0.1 after clock tree synthesis | one attempt, not finished: stopped in global routing. The failing path, from `share_i` through the share lookup, has since been registered |
| `hg_queue_manager` | `CELLS` 512, `STREAMS` 64, `QUEUE_PORTS` 2, `SLOT_PORTS` 2 | current | 61,789 | 10,657 | 60,181, 0 | 0 | +195.5 | +2.8 | pass (detailed routing peaks at 20.0 GB on 4 threads) |
| `hg_mgmt` | `STREAMS` 64 | earlier | 78,564 before routing | 12,301 | 76,790, not routed | | +113.7 after global routing | -2.4 after global routing | fails after two attempts: detailed routing did not fit in the machine's 23 GB |

Sources are current where the unit was laid out on the sources of this
release, and earlier where it was laid out on older sources. `hg_mac` and
`hg_reconfig` were laid out on sources that differ from the final ones only
in package fields they do not read and in files of units they do not
contain. Of the earlier rows, `hg_host_port` and `hg_time_base` have no file
and no package type they read changed since. `hg_ingress_port` passed on the
sources before its receive and timing changes (R7-37, R7-38 and R7-41 of the
design review) and has not been laid out since. A unit whose result
is not pass has no routed figures, and its row gives the last figures the
flow reported. Hold at the slow corner and setup at the fast corner are
positive in every routed unit.

| Target | Runs | Result |
|---|---|---|
| `make gl-synth` | synthesis of `hg_top` at `GL_SIZES` (two MAC ports, 512 cells, 16 streams, 8 buckets, 16 dispatch entries) into `build/syn/gl/` | 659,051 cells, 117,932 um2, on the final sources, 32 min on a loaded machine, peak memory 2.8 GB |
| `make gl-timing` | timing of that netlist as in `make synth` | not run |
| `make gl-reset` | reset release, `STATUS` polled until `READY`, `ID` read, 100 more core cycles | passes on the netlist of the final sources, with the library's clock gate model and register file models that drive X after every read clock edge without a read, `READY` at core cycle 542, every control output known to core cycle 646 |
| `make gl-forwarding` | two streams written, five frames sent between the two ports and one to an unknown address, every transmitted frame compared with bytes and an FCS computed in the testbench | passes, 5 of 5 frames in 1,664 core cycles, on the same netlist |
| `make gl-rtl` | both tests on the RTL in Verilator | both pass, `READY` at core cycle 542, 5 of 5 frames in 1,664 core cycles |

The gate-level tests run the netlist in Icarus Verilog under `dv/gl/hg_gl_tb.sv`,
without delays and from X in every flop and macro line, and never start a
synthesis.

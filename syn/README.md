# Synthesis and layout

The design is built with the stock OpenROAD flow scripts (`FLOW_HOME`,
default `/opt/orfs/flow`) on the ASAP7 PDK from `config.mk` and
`constraint.sdc`, in `build/syn/`. `UNIT` names the top module, `hg_top`
when empty. `timing.tcl` reports timing after synthesis, again after
`repair_design -pre_placement` because synthesis leaves the nets to many
macro pins unbuffered, and after layout.

## Flow settings

| Setting | Value | Reason |
|---|---|---|
| `SYNTH_HDL_FRONTEND` | `slang` | the RTL uses packages and packed structs |
| `SYNTH_ARGS`, `ABC_CLOCK_PERIOD_IN_PS` | `-noabc`, 1739 | the flow's ABC run, timed at the core period, maps the design, and the generic pass before it cost setup slack |
| `ADDER_MAP_FILE` | empty | the full-adder map made multipliers slower |
| `VERILOG_DEFINES` | `-D HG_RAM_MACROS` | large RAMs are built from register files |
| `ADDITIONAL_LEFS`, `ADDITIONAL_LIBS` | the three `fakeregfile` views | the macros behind `hg_ram_1r1w` and `hg_ram_2clk`, with the one liberty view added to both corners |
| `GDS_ALLOW_EMPTY` | `fake.*` | the register-file views have no layout |
| `CORNER`, `CORNERS` | `WC`, `WC BC` | synthesis at the slow corner, timing at both |
| `CORE_UTILIZATION`, `PLACE_DENSITY`, `MACRO_PLACE_HALO`, `CORE_ASPECT_RATIO`, `CORE_MARGIN` | 40, 0.55, `2 2`, 1, 2 | value for every unit without its own |
| the first three in `hg_mac`, `hg_ingress_port` and `hg_policer` | 20, 0.45, `8 4` | the macro pins lie on one edge, so each macro keeps 8 um free for the router to fan them out, and the core grows to make room; `hg_policer` still overflowed in global routing after 40 extra iterations at the general settings |
| `CORE_UTILIZATION` in `hg_mgmt` | 30 | its 5,745 pins need about 550 um of die edge at the pin placer's two-track spacing |
| `DETAIL_PLACEMENT_ARGS` in `hg_classifier` | `-max_displacement {2000 400}` | its 232 register files leave cells that global placement put inside the macro field further from a free row than the default move limit |
| `HOLD_SLACK_MARGIN` in `hg_mac` | 20 ps | its XGMII and gray count outputs come straight from flops and meet output hold by only a few ps after repair, which routing takes back |
| `TNS_END_PERCENT` | 100 | timing repair works on every failing endpoint |
| `DETAILED_ROUTE_END_ITERATION` | 30 | routing ends with a violation count, which fails the layout check, rather than iterating on stubborn tiles |

## Constraints

| Clock | Port | Period (ps) |
|---|---|---|
| `core` | `clk_core_i`, in a unit `clk_i` | 1,739 |
| `tx` | `clk_tx_i` | 6,400 |
| `rx0` to `rx7` | `clk_rx_i[n]`, in `hg_mac` `clk_rx_i` | 6,400 |

Every other port has a maximum input or output delay of 20 % of its clock's
period and a minimum of 3 % (inputs) or -1 % (outputs). The XGMII receive
pins, `rst_rx_ni` and `rx_count_gray_o` belong to the receive clock of their
port, the XGMII transmit pins, `tx_count_i` and `rst_tx_ni` to the transmit
clock, and all other ports to the core clock. The delays count from the
clock's arrival at a flop of the block, because the flops beyond the ports
hang on the same balanced tree.

| Exception | Reason |
|---|---|
| `set_max_delay -ignore_clock_latency` at the shorter of the two periods, between every pair of clocks | every crossing is a gray code, an `hg_sync_cell` input or an `hg_pulse_sync` toggle clear, and the bits of a gray code must arrive within one sampling period |
| `set_false_path -hold` between every pair of clocks | the capture edge has no fixed relation to the launch edge |
| `set_false_path` from the reset ports of `hg_top` | they clear only the flops of `hg_reset_sync`, whose release is retimed, while a unit's reset input is timed |
| `sta_recovery_removal_checks_enabled` 0 in synthesis | reset trees are unbuffered before placement, and the flow's copy of the constraints drops the setting, so recovery and removal are timed from floorplan on |

A crossing that bypasses the synchronizers is not found by the crossing limit.

## RAM mapping

Under `HG_RAM_MACROS`, which only this flow defines, `hg_ram_1r1w` builds a
RAM of more than 4,096 bits from the macro kind of least total area and
keeps smaller ones in flops. Narrow words are packed a power of two to a
line and written through the bit mask. The registered row select is copied
per 32 output bits in an `hg_replica_reg` (`keep_hierarchy`), because a
single copy becomes a long buffer chain and Yosys merges copies that are not
kept apart. `hg_ram_2clk` maps the same way without packing, for
`hg_async_fifo` storage above 4,096 bits and ingress FIFOs from 1,024 bits.

| Macro, 1R1W | Words x bits | Outline (um) | Area (um2) |
|---|---|---|---|
| `fakeregfile_128x64` | 128 x 64 | 8.36 x 33.6 | 275.2 |
| `fakeregfile_64x64` | 64 x 64 | 8.36 x 28.0 | 229.3 |
| `fakeregfile_32x46` | 32 x 46 | 6.08 x 16.8 | 82.4 |

The PDK gives each macro a LEF, with its signal pins on M4 at every other
track along one edge, and a liberty view without a logic function, with one
typical condition (0.7 V, 25 °C) used at both corners and fixed arcs of
218 ps from clock to read data and 50 ps of setup and hold. It has no GDS,
and its Verilog models cannot be used, so `models/` holds behavioral models
without delays. `hg_ram_1r1w` relies on what they assume: read data holds
while `ren_in` is low, the write mask is active high, and a read of the line
being written returns the old line.

## Layout

`make pnr-unit` lays out one unit, and `make pnr` every unit of `hg_top`
but the reset synchronizers and the transmit cycle counter, smallest first.
Each is timed with extracted parasitics and propagated clocks at both
corners. Units above 40,000 cells use the reduced sizes of the results
table, set in `config.mk` for layout only. The buffer and queues keep the
512 cells of the gate-level netlist, and streams stay at 64, because at 32
the slot tables fall back to flops and the unit grows. The reduced queue
manager keeps ports 0 and 1 and ties the others idle. `hg_egress_lane` is
laid out at production size, with its dispatch tables of 1,024 entries,
although it is past 40,000 cells. Its detailed routing holds 18.9 GB at six
threads, so it needs the machine to itself.

`check_layout.py` fails a unit when the flow did not finish, a report is
missing, the router reports a DRC violation, slack is negative at either
corner, a clock is off its period, a net of two or more pins has no wire,
or a port or register is unconstrained. A unit is synthesized again only
when the packages or its own file change, so its build folder must be
removed by hand after any other change.

## Gate level

The gate-level tests run the reduced netlist in Icarus Verilog under
`dv/gl/hg_gl_tb.sv`, without delays and from X in every flop and macro
line. They fail on an unknown handshake, response or `irq_o` after reset, an
unknown `xgmii_txc_o` after `rst_tx_ni`, at core cycle 8,000, after 20
errors, on frames 3,000 core cycles late, and after `GL_RESET_TIMEOUT` or
`GL_FORWARDING_TIMEOUT` (1,800 s and 3,600 s). They never start a
synthesis and warn when an RTL file is newer than the netlist.

## Results

Setup is at the slow corner and hold at the fast corner, after
pre-placement buffering in synthesis. Synthesis cells and area are before
buffering, register files counted as cells. The whole-design result of the
current sources is not available (see Known issues in `README.md`).

| `make synth` | Result |
|---|---|
| `hg_top` | not run on the current sources |

| `make synth-unit UNIT=` | Cells | Register files | Area (um2) | Setup (ps) | Hold (ps) |
|---|---|---|---|---|---|
| `hg_mac` | 9,283 | 8 | 1,958 | +1,042 | -26 |
| `hg_time_base` | 14,125 | 0 | 2,223 | +445 | +21 |
| `hg_reconfig` | 21,633 | 16 | 7,437 | +456 | +21 |
| `hg_ingress_port` | 29,235 | 15 | 5,659 | +387 | +2 |
| `hg_queue_port` | 30,103 | 64 | 21,581 | +338.1 | +2.2 |
| `hg_sync` | 34,026 | 0 | 4,697 | +170.4 | +21.1 |
| `hg_policer` | 34,671 | 32 | 13,511 | +226 | +21 |
| `hg_classifier` | 35,127 | 232 | 68,559 | +642 | +19 |
| `hg_egress_lane` | 42,599 | 16 | 10,739 | +32 | +2 |
| `hg_mgmt` | 65,214 | 104 | 37,314 | +436.2 | +11.3 |
| `hg_buffer_manager` | 102,743 | 836 | 242,822 | +37.1 | +1.9 |
| `hg_queue_manager` | 325,824 | 1,088 | 342,083 | +186.7 | +2.2 |

The hold figure of `hg_mac` is at flops that drive output ports directly.
Its synthesis and layout figures are from the sources before the XGMII
transmit pin register took the transmitter's reset, which changes the type
of those flops but not the path from them to the pins.
`hg_scrubber` and `hg_host_port` are synthesized only by their layouts.

| `make pnr-unit UNIT=` | Parameters | Cells | Area (um2) | Nets, unrouted | Router DRC | Setup (ps) | Hold (ps) | Result |
|---|---|---|---|---|---|---|---|---|
| `hg_scrubber` | production | 827 | 100 | 938, 0 | 0 | +722.5 | +39.5 | pass |
| `hg_host_port` | production | 1,149 | 143 | 1,212, 0 | 0 | +892.4 | +38.0 | pass |
| `hg_mac` | production | 13,826 | 2,349 | 11,835, 0 | 0 | +885.5 | +10.3 | pass, on the sources before the transmit pins took their reset |
| `hg_time_base` | production | 18,461 | 2,519 | 17,851, 0 | 0 | +270.0 | +16.4 | pass |
| `hg_reconfig` | production | 27,072 | 7,916 | 26,918, 0 | 0 | +175.7 | +15.0 | pass |
| `hg_ingress_port` | production, port 0 |  |  |  |  |  |  | not run |
| `hg_sync` | production | 38,437 | 5,047 | 39,155, 0 | 0 | +64.8 | +24.8 | pass, on the sources before the first close from a mark below D |
| `hg_policer` | production |  |  |  |  |  |  | not passed: at the general settings global routing still overflowed after 40 extra iterations; with the settings of `hg_mac` it has not run to the end |
| `hg_classifier` | production |  |  |  |  |  |  | detailed placement failed without `DETAIL_PLACEMENT_ARGS` (523 cells unplaced); not run with it |
| `hg_egress_lane` | production, port 0 | 51,219 | 11,481 | 50,560, 0 | 0 | +17.8 | +17.8 | pass |
| `hg_buffer_manager` | `CELLS` 512 |  |  |  |  |  |  | not run |
| `hg_queue_manager` | `CELLS` 512, `STREAMS` 64, `QUEUE_PORTS` 2, `SLOT_PORTS` 2 |  |  |  |  |  |  | not run |
| `hg_mgmt` | `STREAMS` 64 |  |  |  |  |  |  | not run |

Layout cells include tap cells and exclude fill. Hold at the slow corner and
setup at the fast corner are positive in every routed unit.

| Target | Runs | Result |
|---|---|---|
| `make gl-synth` | synthesis of `hg_top` at `GL_SIZES` (two MAC ports, 512 cells, 16 streams, 8 buckets, 16 dispatch entries) into `build/syn/gl/` | 598,296 cells, 109,457 um2, peak memory 3.0 GB |
| `make gl-timing` | timing of that netlist as in `make synth` | not run |
| `make gl-reset` | reset release, `STATUS` polled until `READY`, `ID` read, 100 more core cycles | passes, `READY` at core cycle 542, every control output known to core cycle 646 |
| `make gl-forwarding` | two streams written, five frames sent between the two ports and one to an unknown address, every transmitted frame compared with bytes and an FCS computed in the testbench | passes, 5 of 5 frames in 1,660 core cycles, the Icarus build holds 7.1 GB |
| `make gl-rtl` | both tests on the RTL in Verilator | both pass at the same sizes, with the same cycle counts |

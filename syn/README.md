# Synthesis and layout

The design is built with the stock OpenROAD flow scripts (`FLOW_HOME`,
default `/opt/orfs/flow`) on the ASAP7 PDK from `config.mk` and
`constraint.sdc`, in `build/syn/`. `UNIT` names the top module, `hg_top` when
empty. `timing.tcl` reports timing after synthesis, again after
`repair_design -pre_placement` because synthesis leaves the nets to many macro
pins unbuffered, and after layout. `check_layout.py` reads the layout reports.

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
| `CORE_UTILIZATION` in `hg_mgmt` | 30 | its 5,745 pins need about 550 um of die edge at the pin placer's spacing |
| `DETAIL_PLACEMENT_ARGS` in `hg_classifier` | `-max_displacement {2000 400}` | cells that global placement leaves inside the field of 232 register files are further from a free row than the default move limit |
| `HOLD_SLACK_MARGIN` in `hg_mac` | 20 ps | its XGMII and gray count outputs come straight from flops, and routing takes back the few ps that hold repair leaves |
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
clock's arrival at a flop of the block, because the flops beyond the ports hang
on the same balanced tree. The XGMII receive pins, `rst_rx_ni` and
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

Under `HG_RAM_MACROS`, which only this flow defines, `hg_ram_1r1w` builds a
RAM of more than 4,096 bits from the macro kind of least total area and keeps
smaller ones in flops. Narrow words are packed a power of two to a line and
written through the bit mask. The registered row select is copied per 32
output bits in a kept `hg_replica_reg`, because one copy becomes a long buffer
chain. `hg_ram_2clk` maps the same way without packing, for `hg_async_fifo`
storage above 4,096 bits and ingress FIFOs from 1,024 bits.

| Macro | Words x bits | Outline (um) | Area (um2) |
|---|---|---|---|
| `fakeregfile_128x64` | 128 x 64 | 8.36 x 33.6 | 275.2 |
| `fakeregfile_64x64` | 64 x 64 | 8.36 x 28.0 | 229.3 |
| `fakeregfile_32x46` | 32 x 46 | 6.08 x 16.8 | 82.4 |

The PDK's views have signal pins on M4 at every other track along one edge, a
liberty view without a logic function at one typical condition (0.7 V, 25 °C)
used at both corners, 218 ps from clock to read data and 50 ps of setup and
hold, and no GDS. Their Verilog models cannot be used, so `models/` holds
behavioral models without delays, which read data that holds while `ren_in`
is low, an active-high write mask and the old line on a read of the line
being written.

## Layout

`make pnr-unit UNIT=` lays out one unit and `make pnr` every unit of `hg_top`
but the reset synchronizers and the transmit cycle counter. Each is timed with
extracted parasitics and propagated clocks at both corners. `check_layout.py`
fails a unit when the flow did not finish, a report is missing, the router
reports a DRC violation, slack is negative at either corner, a clock is off
its period, a net of two or more pins has no wire, or a port or register is
unconstrained. A unit past 40,000 cells is laid out at the reduced sizes of
`config.mk` (`LAYOUT_PARAMS_<unit>`): the buffer and queues keep 512 cells,
streams stay at 64 because at 32 the slot tables fall back to flops, and the
queue manager keeps ports 0 and 1. `hg_egress_lane` is laid out at production
size. A unit is synthesized again only when the packages or its own file
change, so its build folder must be removed after any other change.

## Results

Setup is at the slow corner and hold at the fast corner. Synthesis figures are
after pre-placement buffering, with cells and area before it and register
files counted as cells.

| `make synth` | Result |
|---|---|
| `hg_top` | not run on the current sources; the last run, before the one-hot held-cell selects, failed setup by 388.9 ps (see Known issues in `README.md`) |

| `make synth-unit UNIT=` | Cells | Register files | Area (um2) | Setup (ps) | Hold (ps) |
|---|---|---|---|---|---|
| `hg_mac` | 9,238 | 8 | 1,948 | +1,042 | -25.5 |
| `hg_time_base` | 14,125 | 0 | 2,223 | +445 | +21 |
| `hg_reconfig` | 21,633 | 16 | 7,437 | +456 | +21 |
| `hg_ingress_port` | 29,235 | 15 | 5,659 | +387 | +2 |
| `hg_queue_port` | 30,103 | 64 | 21,581 | +338.1 | +2.2 |
| `hg_sync` | 34,026 | 0 | 4,697 | +170.4 | +21.1 |
| `hg_policer` | 34,671 | 32 | 13,511 | +226 | +21 |
| `hg_classifier` | 35,127 | 232 | 68,559 | +642 | +19 |
| `hg_egress_lane` | 42,867 | 16 | 10,770 | -31.1 | +2.2 |
| `hg_mgmt` | 65,214 | 104 | 37,314 | +436.2 | +11.3 |
| `hg_buffer_manager` | 102,743 | 836 | 242,822 | +37.1 | +1.9 |
| `hg_queue_manager` | 325,824 | 1,088 | 342,083 | +186.7 | +2.2 |

The hold figure of `hg_mac` is at flops that drive output ports directly.
The setup figure of `hg_egress_lane` is a path from the input `qhead_i`
through the lower-class selection to the output `fetch_o`, which carries the
port budgets at both ends; its worst path between flops has +315.4 ps.
`hg_mgmt` and `hg_buffer_manager` were synthesized before the arm of error
injection became a one-cycle pulse. `hg_scrubber` and `hg_host_port` are
synthesized only by their layouts.

| `make pnr-unit UNIT=` | Parameters | Cells | Area (um2) | Nets, unrouted | Router DRC | Setup (ps) | Hold (ps) | Result |
|---|---|---|---|---|---|---|---|---|
| `hg_scrubber` | production | 827 | 100 | 938, 0 | 0 | +722.5 | +39.5 | pass |
| `hg_host_port` | production | 1,149 | 143 | 1,212, 0 | 0 | +892.4 | +38.0 | pass |
| `hg_mac` | production | 13,612 | 2,324 | 11,637, 0 | 0 | +870.3 | +3.0 | pass |
| `hg_time_base` | production | 18,461 | 2,519 | 17,851, 0 | 0 | +270.0 | +16.4 | pass |
| `hg_reconfig` | production | 27,072 | 7,916 | 26,918, 0 | 0 | +175.7 | +15.0 | pass |
| `hg_ingress_port` | production, port 0 | 37,238 | 6,473 | 33,162, 0 | 0 | +76.9 | +30.8 | pass |
| `hg_sync` | production | 38,561 | 5,058 | 39,276, 0 | 0 | +53.5 | +27.3 | pass |
| `hg_policer` | production | 60,709 before routing | 15,195 | | | -110.5 after global routing | +28.8 after global routing | fails: detailed routing outgrew the machine's 23 GB at 20 % of its first pass |
| `hg_classifier` | production | 79,968 before clock tree synthesis | | | | -540.3 after placement | | fails: the clock tree's legalization left 77 cells unplaced among its 232 register files, after detailed placement with `DETAIL_PLACEMENT_ARGS` passed |
| `hg_egress_lane` | production, port 0 | 51,219 | 11,481 | 50,560, 0 | 0 | +17.8 | +17.8 | pass, on the sources before the lower-class hold after a step |
| `hg_buffer_manager` | `CELLS` 512 | 109,618 after clock tree synthesis | | | | -252.3 after clock tree synthesis | +0.1 after clock tree synthesis | not finished after one attempt: global routing was still removing overflow when the run was stopped. The failing path runs from `share_i` through the share lookup to `u_admission.reserved_below_q` |
| `hg_queue_manager` | `CELLS` 512, `STREAMS` 64, `QUEUE_PORTS` 2, `SLOT_PORTS` 2 | 57,472 | 10,157 | 56,091, 0 | 0 | +230.2 | +20.0 | pass |
| `hg_mgmt` | `STREAMS` 64 | 78,564 before routing | 12,301 | 76,790, not routed | | +113.7 after global routing | -2.4 after global routing | fails after two attempts: detailed routing grew by about 7 GB for each tenth of its first pass, to 18 GB at 20 % beside another routing and to 20.8 GB at 40 % alone, and neither finished |

Layout cells include tap cells and exclude fill. Hold at the slow corner and
setup at the fast corner are positive in every routed unit. A unit whose
result is not pass has no routed figures, and its row gives the last figures
the flow reported.

| Target | Runs | Result |
|---|---|---|
| `make gl-synth` | synthesis of `hg_top` at `GL_SIZES` (two MAC ports, 512 cells, 16 streams, 8 buckets, 16 dispatch entries) into `build/syn/gl/` | 597,385 cells, 109,423 um2, peak memory 2.9 GB |
| `make gl-timing` | timing of that netlist as in `make synth` | not run |
| `make gl-reset` | reset release, `STATUS` polled until `READY`, `ID` read, 100 more core cycles | passes, `READY` at core cycle 542, every control output known to core cycle 646 |
| `make gl-forwarding` | two streams written, five frames sent between the two ports and one to an unknown address, every transmitted frame compared with bytes and an FCS computed in the testbench | passes, 5 of 5 frames in 1,660 core cycles |
| `make gl-rtl` | both tests on the RTL in Verilator | both pass at the same sizes, with the same cycle counts |

The gate-level tests run the netlist in Icarus Verilog under `dv/gl/hg_gl_tb.sv`,
without delays and from X in every flop and macro line, and never start a
synthesis.

# Synthesis and layout

The design is built with the stock OpenROAD flow scripts (`FLOW_HOME`,
default `/opt/orfs/flow`) on the ASAP7 PDK from one `config.mk` and one
`constraint.sdc`. `UNIT` names the top module, `hg_top` when empty. Each run
writes a timing summary to `reports/asap7/<top>/base/` of its build folder:
`hg_timing_synth.rpt` after synthesis, repeated after `repair_design
-pre_placement` because synthesis leaves nets to many macro pins unbuffered,
and `hg_timing_final.rpt` after layout.

| Target | Builds | Folder |
|---|---|---|
| `make synth` | `hg_top` at production size, timed at both corners | `build/syn/hg_top/` |
| `make synth-unit UNIT=<unit>` | one unit at production size | `build/syn/<unit>/` |
| `make pnr`, `make pnr-unit UNIT=<unit>` | every unit of `PNR_UNITS`, or one, through layout and `check_layout.py` | `build/syn/pnr/<unit>/` |
| `make gl-synth`, `make gl` | the reduced netlist and its simulation | `build/syn/gl/`, `build/gl/` |

## Flow settings

| Setting | Value | Reason |
|---|---|---|
| `SYNTH_HDL_FRONTEND` | `slang` | the RTL uses packages and packed structs |
| `SYNTH_ARGS` | `-noabc` | the flow's timing-driven ABC run maps the design, and the generic pass before it cost setup slack |
| `ADDER_MAP_FILE` | empty | the full-adder map made multipliers slower |
| `CORNER`, `CORNERS` | `WC`, `WC BC` | synthesis at the slow corner, timing at both |
| `VERILOG_DEFINES` | `-D HG_RAM_MACROS` | large RAMs are built from register files |
| `CORE_UTILIZATION`, `PLACE_DENSITY`, `MACRO_PLACE_HALO` | 40, 0.55, `2 2` | general setting |
| the same, in `hg_mac` and `hg_ingress_port` | 20, 0.45, `8 4` | the pins of `fakeregfile_32x46` lie on one edge at every other M4 track and are reached only along M4 |
| `HOLD_SLACK_MARGIN` in `hg_mac` | 20 ps | its XGMII and gray count outputs come straight from flops and meet the output hold requirement by only a few ps after repair, which routing takes back |
| `CORE_UTILIZATION` in `hg_mgmt` | 30 | its 5,745 pins need about 550 um of die edge |
| `GDS_ALLOW_EMPTY` | `fake.*` | the register-file views have no layout |
| `TNS_END_PERCENT` | 100 | timing repair works on every failing endpoint |
| `DETAILED_ROUTE_END_ITERATION` | 30 | routing ends with a violation count, which fails the check |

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
clock's arrival at a flop of the block in that clock (`-reference_pin`),
because the flops beyond the ports hang on the same balanced tree. With
ideal clocks this is the clock edge.

| Exception | Reason |
|---|---|
| `set_max_delay -ignore_clock_latency` at the shorter period, between every pair of clocks | every crossing is a gray code, an `hg_sync_cell` input or an `hg_pulse_sync` toggle clear, and the bits of a gray code must arrive within one sampling period |
| `set_false_path -hold` between every pair of clocks | the capture edge has no fixed relation to the launch edge |
| `set_false_path` from the reset ports of `hg_top` | they clear only the flops of `hg_reset_sync`, whose release is retimed |
| `sta_recovery_removal_checks_enabled` 0 in synthesis | reset trees are unbuffered before placement; the flow's copy of the constraints drops it, so recovery and removal are timed from floorplan on |

A crossing that bypasses the synchronizers is not found by the crossing limit.

## RAMs

With `HG_RAM_MACROS`, which only this flow defines, `hg_ram_1r1w` builds a
RAM of more than 4,096 bits from the register files below, picking the macro
of least total area, and keeps smaller ones in flops. Narrow words are
packed several to a line through the bit write mask. The registered tile
select has one copy per 32 output bits in an `hg_replica_reg`
(`keep_hierarchy`), because Yosys otherwise merges the copies. `hg_ram_2clk`
is built the same way without packing and holds the `hg_async_fifo` storage
and ingress FIFOs of 1,024 bits or more.

| Macro, 1R1W | Words x bits | Area (um2) |
|---|---|---|
| `fakeregfile_128x64` | 128 x 64 | 275.2 |
| `fakeregfile_64x64` | 64 x 64 | 229.3 |
| `fakeregfile_32x46` | 32 x 46 | 82.4 |

The PDK has no simulation models of them, so `models/` holds behavioral
ones. They assume what the liberty view leaves open: read data holds while
`ren_in` is low, the write mask is active high, and a read of the line being
written returns the old line.

## Layout

`make pnr` takes every unit instanced in `hg_top` (apart from the reset
synchronizers and the transmit cycle counter) through floorplan, placement,
clock tree, routing and fill, smallest first. The routed unit is timed with
extracted parasitics and propagated clocks at both corners, and
`check_layout.py` fails it when the flow did not finish, on a router DRC
violation, on a signal net of two or more pins without a wire, on negative
setup or hold slack at either corner, on a clock at another period than
above, or on an unconstrained port or register. Units above 40,000 cells
are laid out at the reduced sizes of the results table, which `config.mk`
passes as top parameters to the layout targets only. Streams and dispatch
entries stay at 64, because below that the slot and dispatch tables fall
back to flops. At its reduced size `hg_queue_manager` instances the queue
ports and slot pipelines of ports 0 and 1 and ties the others idle. The flow
synthesizes a unit again only when the packages or the unit's own file
change, so a build folder must be removed by hand after any other change.

## Gate level

`make gl-synth` synthesizes `hg_top` at the sizes of `GL_SIZES` (two MAC
ports, 512 cells, 16 streams, 8 buckets, 16 dispatch entries). The netlist
runs in Icarus Verilog with the PDK's cell models and `models/`, without
delays and from X in every flop and macro line, under `dv/gl/hg_gl_tb.sv`.
`make gl-reset` releases the resets, polls `STATUS` until `READY`, reads
`ID` and stops 100 core cycles later. `make gl-forwarding` then writes two
streams, sends five frames between the two ports and one to an unknown
address, and compares every transmitted frame with bytes and an FCS computed
in the testbench. Both fail on an unknown value on the AXI handshakes and
responses or `irq_o` after reset, and on `xgmii_txc_o` once `rst_tx_ni` is
released. A run fails at core cycle 8,000, after 20 errors, or when frames
are 3,000 core cycles late, and `GL_RESET_TIMEOUT` and
`GL_FORWARDING_TIMEOUT` (1,800 s and 3,600 s) bound its wall time. The
targets never start a synthesis, fail when the netlist is missing, and warn
when an RTL file is newer than the netlist.
`make gl-rtl` runs both on the RTL in Verilator.

## Results

Setup is at the slow corner and hold at the fast corner. Cells and area are
those of the netlist before buffering, register files counted as cells.

| `make synth` | Cells | Register files | Area (um2) | Setup (ps) | Hold (ps) |
|---|---|---|---|---|---|
| `hg_top`, on the sources before the one-hot held-cell selects and the port delay reference | 1,167,890 | 2,571 | 836,501 | -388.9 | -20.8 |

The worst setup path of that run went from `give_queue_q` of a queue port to
its per-queue cell counts through a chain of fanout buffers. The one-hot held-cell
selects are meant to remove that chain. They are checked by unit synthesis,
the tests and an equivalence proof of the queue port run outside the
repository, not by a whole-design synthesis. The report gives only the worst path of
each group, so the paths behind it are not known. The hold figure is at
output ports driven from flops, with ideal clocks. The run took 3 h 48 min
with a peak of 8.6 GB.

| `make synth-unit UNIT=` | Cells | Register files | Area (um2) | Setup (ps) | Hold (ps) |
|---|---|---|---|---|---|
| `hg_mac` | 9,283 | 8 | 1,958 | +1,042 | -26 |
| `hg_time_base` | 14,125 | 0 | 2,223 | +445 | +21 |
| `hg_reconfig` | 21,633 | 16 | 7,437 | +456 | +21 |
| `hg_ingress_port` | 29,235 | 15 | 5,659 | +387 | +2 |
| `hg_queue_port` | 30,103 | 64 | 21,581 | +338.1 | +2.2 |
| `hg_sync` | 33,273 | 0 | 4,581 | +173.9 | +21.1 |
| `hg_policer` | 34,671 | 32 | 13,511 | +226 | +21 |
| `hg_classifier` | 35,127 | 232 | 68,559 | +642 | +19 |
| `hg_egress_lane` | 42,599 | 16 | 10,739 | +32 | +2 |
| `hg_mgmt` | 65,214 | 104 | 37,314 | +436.2 | +11.3 |
| `hg_buffer_manager` | 102,743 | 836 | 242,822 | +37.1 | +1.9 |
| `hg_queue_manager` | 325,824 | 1,088 | 342,083 | +186.7 | +2.2 |

The hold figure of `hg_mac` is at flops that drive output ports directly.
`hg_scrubber` and `hg_host_port` are synthesized only by their layouts.

| `make pnr-unit UNIT=` | Parameters | Cells | Area (um2) | Nets, unrouted | Router DRC | Setup (ps) | Hold (ps) | Result |
|---|---|---|---|---|---|---|---|---|
| `hg_scrubber` | production | 827 | 100 | 938, 0 | 0 | +722.5 | +39.5 | pass |
| `hg_host_port` | production | 1,149 | 143 | 1,212, 0 | 0 | +892.4 | +38.0 | pass |
| `hg_mac` | production | 13,826 | 2,349 | 11,835, 0 | 0 | +885.5 | +10.3 | pass |
| `hg_time_base` | production | 18,461 | 2,519 | 17,851, 0 | 0 | +270.0 | +16.4 | pass |
| `hg_reconfig` | production | 27,072 | 7,916 | 26,918, 0 | 0 | +175.7 | +15.0 | pass |
| `hg_ingress_port` | production, port 0 |  |  |  |  |  |  | not run |
| `hg_sync` | production |  |  |  |  |  |  | not run |
| `hg_policer` | production |  |  |  |  |  |  | not run |
| `hg_classifier` | production |  |  |  |  |  |  | not run |
| `hg_egress_lane` | `DISPATCH_ENTRIES` 64, port 0 |  |  |  |  |  |  | not run |
| `hg_buffer_manager` | `CELLS` 512 |  |  |  |  |  |  | not run |
| `hg_queue_manager` | `CELLS` 512, `STREAMS` 64, `QUEUE_PORTS` 2, `SLOT_PORTS` 2 |  |  |  |  |  |  | not run |
| `hg_mgmt` | `STREAMS` 64 |  |  |  |  |  |  | not run |

Layout cells include tap cells and exclude fill. Hold at the slow corner and
setup at the fast corner are positive in every routed unit.

| Gate level | Result |
|---|---|
| `make gl-synth` | 596,614 cells, 109,256 um2, in 1 h 18 min with a peak of 3.0 GB |
| `make gl-reset` | passes: `READY` at core cycle 542, every control output known to core cycle 646 (560 s) |
| `make gl-forwarding` | passes: 5 of 5 frames in 1,660 core cycles (1,112 s); the Icarus build holds 7.1 GB |
| `make gl-rtl` | both pass on the RTL at the same sizes, with the same cycle counts |

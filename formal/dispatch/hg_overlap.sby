[tasks]
bmc
narrow
invariants
cover

[options]
# Bounded. The bmc task runs 28 cycles from reset in the general
# environment, where the first guarded lower-class commit can happen at
# step 26. An entry is first resolved after a guarded commit at step 31, so
# the narrow task carries all three properties to depth 32 in the narrowed
# environment of the cover (see NARROW in the harness). It skips the checks
# of the first 25 steps, which the bmc task covers in the wider
# environment. The cover reaches that scenario at step 31.
#
# No unbounded proof was found. k-induction at depth 14, with invariants
# that kept the guard times of the slot service, the walker's last result
# and its results in flight at or after the tracked frame end, passed its
# base case but failed its step, because in an unreachable state the
# walker's cursor lags time by many cycles. Bounding that lag needs an
# invariant on the walker's progress against time. abc pdr left the outputs
# undecided after 10 minutes.
bmc: mode bmc
bmc: depth 28
bmc: timeout 3600
narrow: mode bmc
narrow: depth 32
narrow: skip 25
narrow: timeout 3600
invariants: mode bmc
invariants: depth 20
invariants: timeout 3600
cover: mode cover
cover: depth 32
cover: timeout 3600

[engines]
bmc: smtbmc yices
narrow: smtbmc yices
invariants: smtbmc yices
cover: btor btormc

[script]
bmc: read_slang -D FORMAL -I rtl/include -G ALLOW_STOP=0 --top hg_overlap_harness hg_pkg.sv hg_ram_1r1w.sv hg_dispatch_table.sv hg_table_walker.sv hg_slot_service.sv hg_guard_limit.sv hg_wire_projection.sv hg_lower_select.sv hg_dispatch.sv hg_overlap_harness.sv
narrow: read_slang -D FORMAL -I rtl/include -G ALLOW_STOP=0 -G NARROW=1 --top hg_overlap_harness hg_pkg.sv hg_ram_1r1w.sv hg_dispatch_table.sv hg_table_walker.sv hg_slot_service.sv hg_guard_limit.sv hg_wire_projection.sv hg_lower_select.sv hg_dispatch.sv hg_overlap_harness.sv
invariants: read_slang -D FORMAL -I rtl/include --top hg_overlap_harness hg_pkg.sv hg_ram_1r1w.sv hg_dispatch_table.sv hg_table_walker.sv hg_slot_service.sv hg_guard_limit.sv hg_wire_projection.sv hg_lower_select.sv hg_dispatch.sv hg_overlap_harness.sv
cover: read_slang -D FORMAL -I rtl/include -G ALLOW_STOP=0 -G NARROW=1 -G ZERO_TIME=1 --top hg_overlap_harness hg_pkg.sv hg_ram_1r1w.sv hg_dispatch_table.sv hg_table_walker.sv hg_slot_service.sv hg_guard_limit.sv hg_wire_projection.sv hg_lower_select.sv hg_dispatch.sv hg_overlap_harness.sv
prep -top hg_overlap_harness
# the dispatcher's own invariants are left to the invariants task, which
# makes the deeper runs about ten times faster
bmc: chformal -assert -remove n:u_dut.*
narrow: chformal -assert -remove n:u_dut.*
cover: chformal -assert -remove n:u_dut.*

[files]
rtl/include/hg_assert.svh rtl/include/hg_assert.svh
rtl/pkg/hg_pkg.sv
rtl/common/hg_ram_1r1w.sv
rtl/dispatch/hg_dispatch_table.sv
rtl/dispatch/hg_table_walker.sv
rtl/dispatch/hg_slot_service.sv
rtl/dispatch/hg_guard_limit.sv
rtl/dispatch/hg_wire_projection.sv
rtl/dispatch/hg_lower_select.sv
rtl/dispatch/hg_dispatch.sv
formal/dispatch/hg_overlap_harness.sv

[tasks]
bounded
invariants
cover

[options]
# bounded, 28 cycles from reset: the first guarded lower-class commit
# can happen at step 26
bounded: mode bmc
bounded: depth 28
invariants: mode bmc
invariants: depth 20
cover: mode cover
cover: depth 28

[engines]
smtbmc yices

[script]
bounded: read_slang -D FORMAL -I rtl/include -G ALLOW_STOP=0 --top hg_overlap_harness hg_pkg.sv hg_ram_1r1w.sv hg_dispatch_table.sv hg_table_walker.sv hg_slot_service.sv hg_guard_limit.sv hg_wire_projection.sv hg_lower_select.sv hg_dispatch.sv hg_overlap_harness.sv
invariants: read_slang -D FORMAL -I rtl/include --top hg_overlap_harness hg_pkg.sv hg_ram_1r1w.sv hg_dispatch_table.sv hg_table_walker.sv hg_slot_service.sv hg_guard_limit.sv hg_wire_projection.sv hg_lower_select.sv hg_dispatch.sv hg_overlap_harness.sv
cover: read_slang -D FORMAL -I rtl/include -G ALLOW_STOP=0 --top hg_overlap_harness hg_pkg.sv hg_ram_1r1w.sv hg_dispatch_table.sv hg_table_walker.sv hg_slot_service.sv hg_guard_limit.sv hg_wire_projection.sv hg_lower_select.sv hg_dispatch.sv hg_overlap_harness.sv
prep -top hg_overlap_harness
# the dispatcher's own invariants are left to the invariants task, which
# makes the deeper run about ten times faster
bounded: chformal -assert -remove n:u_dut.*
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

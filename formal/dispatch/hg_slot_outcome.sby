[tasks]
bmc
invariants
cover

[options]
# Bounded, 16 cycles from reset: the slot initialization, an enqueue and an
# entry that discards two late frames end by step 14. No induction was
# found for the same reason as in hg_slots.sby.
bmc: mode bmc
bmc: depth 16
bmc: timeout 3600
invariants: mode bmc
invariants: depth 16
invariants: timeout 3600
cover: mode cover
cover: depth 16
cover: timeout 3600

[engines]
# bitwuzla takes about half the time of yices on the two deep tasks
bmc: smtbmc bitwuzla
invariants: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL -I rtl/include --top hg_slot_outcome_harness hg_pkg.sv hg_ram_1r1w.sv hg_slot_pipeline.sv hg_slot_service.sv hg_slot_outcome_harness.sv
prep -top hg_slot_outcome_harness
memory_map
bmc: chformal -assert -remove n:u_service.* n:u_slots.*
cover: chformal -assert -remove n:u_service.* n:u_slots.*

[files]
rtl/include/hg_assert.svh rtl/include/hg_assert.svh
rtl/pkg/hg_pkg.sv
rtl/common/hg_ram_1r1w.sv
rtl/queue/hg_slot_pipeline.sv
rtl/dispatch/hg_slot_service.sv
formal/dispatch/hg_slot_outcome_harness.sv

[tasks]
prove
cover

[options]
# Unbounded, by k-induction at depth 6. The harness ties the slot words,
# the request in flight and the state of the slot service to the watched
# frame and the entry in service (the h_ invariants). They are proved
# together with the three properties and the assertions of the slot service
# and slot pipeline.
prove: mode prove
prove: depth 6
prove: timeout 3600
cover: mode cover
cover: depth 16
cover: timeout 3600

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL -I rtl/include --top hg_slot_outcome_harness hg_pkg.sv hg_ram_1r1w.sv hg_slot_pipeline.sv hg_slot_service.sv hg_slot_outcome_harness.sv
prep -top hg_slot_outcome_harness
memory_map
cover: chformal -assert -remove n:u_service.* n:u_slots.*

[files]
rtl/include/hg_assert.svh rtl/include/hg_assert.svh
rtl/pkg/hg_pkg.sv
rtl/common/hg_ram_1r1w.sv
rtl/queue/hg_slot_pipeline.sv
rtl/dispatch/hg_slot_service.sv
formal/dispatch/hg_slot_outcome_harness.sv

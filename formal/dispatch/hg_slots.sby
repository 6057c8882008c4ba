[tasks]
bmc
cover

[options]
# Bounded, 18 cycles from reset: slot initialization, the watched enqueue,
# and an entry that discards it as late and completes (step 16). The slot
# RAM holds frames of many cycles, so an induction would need its words
# tied to the harness's record of admissions, which was not written.
bmc: mode bmc
bmc: depth 18
bmc: timeout 3600
cover: mode cover
cover: depth 18
cover: timeout 3600

[engines]
# abc bmc3 reaches depth 18 in under a minute, where smtbmc takes minutes
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -I rtl/include --top hg_slots_harness hg_pkg.sv hg_ram_1r1w.sv hg_slot_pipeline.sv hg_slot_service.sv hg_slots_harness.sv
prep -top hg_slots_harness

[files]
rtl/include/hg_assert.svh rtl/include/hg_assert.svh
rtl/pkg/hg_pkg.sv
rtl/common/hg_ram_1r1w.sv
rtl/queue/hg_slot_pipeline.sv
rtl/dispatch/hg_slot_service.sv
formal/dispatch/hg_slots_harness.sv

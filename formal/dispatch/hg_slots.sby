[tasks]
bounded
cover

[options]
bounded: mode bmc
# bounded proof, 18 cycles from reset: slot initialization, the watched
# enqueue, and an entry that discards it as late and completes (step 16)
bounded: depth 18
cover: mode cover
cover: depth 18

[engines]
bounded: smtbmc yices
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

[tasks]
bmc
cover

[options]
# Bounded, 18 cycles from reset: slot initialization, the watched enqueue,
# and an entry that discards it as late and completes (step 16). The
# assertions of the slot pipeline and the slot service are checked to the
# same depth.
#
# No induction is possible, because the harness knows the watched frame only
# by its handle, and the handles repeat after 8,192 enqueues. With the slot
# full, refused enqueues can carry the count round until the newer frame's
# handle comes up again. Once the older frame has left, the watched frame is
# admitted behind the remaining one with the same handle, and the fetch of
# that frame is taken for the watched one. With enqueues stopped before
# the handle count wraps, abc pdr left the properties undecided after 15
# minutes, and strengthening invariants would repeat those of
# hg_slot_outcome.sby. That harness marks the watched frame with the sync
# flag instead and proves the same two properties by k-induction, with both
# streams in use and the egress port, the projection and the counters free.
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
read_slang --no-synthesis-define -D FORMAL -I rtl/include --top hg_slots_harness hg_pkg.sv hg_ram_1r1w.sv hg_slot_pipeline.sv hg_slot_service.sv hg_slots_harness.sv
prep -top hg_slots_harness

[files]
rtl/include/hg_assert.svh rtl/include/hg_assert.svh
rtl/pkg/hg_pkg.sv
rtl/common/hg_ram_1r1w.sv
rtl/queue/hg_slot_pipeline.sv
rtl/dispatch/hg_slot_service.sv
formal/dispatch/hg_slots_harness.sv

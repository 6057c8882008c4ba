[tasks]
prove
bmc
narrow
invariants
cover

[options]
# The prove task proves p_commit_before_entry and p_send_resolves by
# k-induction at depth 10, in the general environment with schedule stops
# allowed. One invariant of the slot service, proved with them, closes the
# step.
#
# p_entry_after_lower is bounded. The bmc task runs 28 cycles from reset in
# the general environment, where the first guarded lower-class commit can
# happen at step 26. An entry is first resolved after a guarded commit at
# step 31, so the narrow task carries all three properties to depth 32 in
# the narrowed environment of the cover (see NARROW in the harness). It
# skips the checks of the first 25 steps, which the bmc task covers in the
# wider environment. The cover reaches that scenario at step 31.
#
# p_entry_after_lower has no induction here, because this environment can
# break it after about 2^30 cycles. Neither the slot answer nor the egress
# port's acceptance has a bound, and an entry may wait for the egress port
# however late. While a scrub discard waits, the walker keeps offering its
# due entry and evaluates it again in every cycle. Once the entry is more
# than a cycle behind, its result and the guard time move later by the cycle
# length at every cycle start, and after about 2^31 ns the entry time that
# is handed over lies before the tracked frame end in the signed 32-bit
# compare. A cursor held back by 2^31 cycles is likewise read as far ahead.
# An induction would need a bound on these waits, which the specification
# does not give.
#
# The invariants task checks the dispatcher's own properties, the
# invariants and the concurrent ones, with a port that takes no fetch in
# the cycle after one it took, as the egress port does (see SPACED_FETCH in
# the harness). The lower-class selector dequeues at most every other cycle
# only because of that pause. The task stays bounded too. With a sync frame
# at every head and the egress port taking every fetch it may, each
# launch-tagged commit lets the cap of the projection follow its own start,
# so the projection can gain the wire time less the commit spacing at every
# commit, and nothing in the harness bounds that gain. Without the pause, an
# induction at depth 10 fails at a_start_ahead from a state in which the
# projected end of the wire lies about 2^31 ns ahead of time. With it, the
# induction fails first at a_deficit_bound.
prove: mode prove
prove: depth 10
prove: timeout 3600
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
prove: smtbmc yices
bmc: smtbmc yices
narrow: smtbmc yices
invariants: smtbmc yices
cover: btor btormc

[script]
prove: read_slang --no-synthesis-define -D FORMAL -I rtl/include --top hg_overlap_harness hg_pkg.sv hg_ram_1r1w.sv hg_dispatch_table.sv hg_launch_time.sv hg_table_walker.sv hg_slot_service.sv hg_guard_limit.sv hg_wire_projection.sv hg_lower_select.sv hg_dispatch.sv hg_overlap_harness.sv
bmc: read_slang --no-synthesis-define -D FORMAL -I rtl/include -G ALLOW_STOP=0 --top hg_overlap_harness hg_pkg.sv hg_ram_1r1w.sv hg_dispatch_table.sv hg_launch_time.sv hg_table_walker.sv hg_slot_service.sv hg_guard_limit.sv hg_wire_projection.sv hg_lower_select.sv hg_dispatch.sv hg_overlap_harness.sv
narrow: read_slang --no-synthesis-define -D FORMAL -I rtl/include -G ALLOW_STOP=0 -G NARROW=1 --top hg_overlap_harness hg_pkg.sv hg_ram_1r1w.sv hg_dispatch_table.sv hg_launch_time.sv hg_table_walker.sv hg_slot_service.sv hg_guard_limit.sv hg_wire_projection.sv hg_lower_select.sv hg_dispatch.sv hg_overlap_harness.sv
invariants: read_slang --no-synthesis-define -D FORMAL -I rtl/include -G SPACED_FETCH=1 --top hg_overlap_harness hg_pkg.sv hg_ram_1r1w.sv hg_dispatch_table.sv hg_launch_time.sv hg_table_walker.sv hg_slot_service.sv hg_guard_limit.sv hg_wire_projection.sv hg_lower_select.sv hg_dispatch.sv hg_overlap_harness.sv
cover: read_slang --no-synthesis-define -D FORMAL -I rtl/include -G ALLOW_STOP=0 -G NARROW=1 -G ZERO_TIME=1 --top hg_overlap_harness hg_pkg.sv hg_ram_1r1w.sv hg_dispatch_table.sv hg_launch_time.sv hg_table_walker.sv hg_slot_service.sv hg_guard_limit.sv hg_wire_projection.sv hg_lower_select.sv hg_dispatch.sv hg_overlap_harness.sv
prep -top hg_overlap_harness
# the dispatcher's own invariants are left to the invariants task, which
# makes the deeper runs about ten times faster, and the induction invariant
# to the prove task
prove: chformal -assert -remove n:u_dut.* n:p_entry_after_lower
bmc: chformal -assert -remove n:u_dut.* n:h_*
narrow: chformal -assert -remove n:u_dut.* n:h_*
cover: chformal -assert -remove n:u_dut.* n:h_*

[files]
rtl/include/hg_assert.svh rtl/include/hg_assert.svh
rtl/pkg/hg_pkg.sv
rtl/common/hg_ram_1r1w.sv
rtl/dispatch/hg_dispatch_table.sv
rtl/dispatch/hg_launch_time.sv
rtl/dispatch/hg_table_walker.sv
rtl/dispatch/hg_slot_service.sv
rtl/dispatch/hg_guard_limit.sv
rtl/dispatch/hg_wire_projection.sv
rtl/dispatch/hg_lower_select.sv
rtl/dispatch/hg_dispatch.sv
formal/dispatch/hg_overlap_harness.sv

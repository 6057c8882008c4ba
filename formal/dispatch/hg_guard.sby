[tasks]
prove
cover

[options]
# unbounded, by k-induction over the limit pipeline
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12
prove: timeout 3600
cover: timeout 3600

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -D FORMAL -I rtl/include --top hg_guard_harness hg_pkg.sv hg_guard_limit.sv hg_guard_harness.sv
prep -top hg_guard_harness

[files]
rtl/include/hg_assert.svh rtl/include/hg_assert.svh
rtl/pkg/hg_pkg.sv
rtl/dispatch/hg_guard_limit.sv
formal/dispatch/hg_guard_harness.sv

[tasks]
prove
cover

[options]
# unbounded: k-induction over 12 steps, with the assertions of both units
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 24
prove: timeout 3600
cover: timeout 3600

[engines]
smtbmc yices

[script]
prove: read_slang --no-synthesis-define -DFORMAL -I. --top hg_reconfig_formal hg_pkg.sv hg_reconfig_pkg.sv hg_commit_ctrl.sv hg_epoch_fanout.sv hg_reconfig_formal.sv
cover: read_slang --no-synthesis-define -DFORMAL -I. -G NS_STEP=1500 --top hg_reconfig_formal hg_pkg.sv hg_reconfig_pkg.sv hg_commit_ctrl.sv hg_epoch_fanout.sv hg_reconfig_formal.sv
prep -top hg_reconfig_formal

[files]
rtl/include/hg_assert.svh
rtl/pkg/hg_pkg.sv
rtl/reconfig/hg_reconfig_pkg.sv
rtl/reconfig/hg_commit_ctrl.sv
rtl/reconfig/hg_epoch_fanout.sv
formal/reconfig/hg_reconfig_formal.sv

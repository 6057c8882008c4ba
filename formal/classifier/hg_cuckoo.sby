[tasks]
bmc
cover

[options]
# Bounded, 28 cycles from any consistent starting table: one insertion with
# a four-move path takes 28 cycles when the read ports are free. An
# unbounded proof would need the insertion engine's path registers tied to
# the table by invariants, which were not written, and abc pdr was stopped
# undecided after three minutes. The covers reach a present key moved by
# another insertion and then looked up (step 12) and an insertion with a
# four-move path (step 24).
bmc: mode bmc
bmc: depth 28
bmc: timeout 3600
cover: mode cover
cover: depth 32
cover: timeout 3600

[engines]
bmc: smtbmc bitwuzla
cover: btor btormc

[script]
read_slang -D FORMAL -I rtl/include --top hg_cuckoo_harness hg_pkg.sv hg_cuckoo_pkg.sv hg_cuckoo_insert.sv hg_cuckoo_harness.sv
prep -top hg_cuckoo_harness

[files]
rtl/include/hg_assert.svh rtl/include/hg_assert.svh
rtl/pkg/hg_pkg.sv
rtl/classifier/hg_cuckoo_pkg.sv
rtl/classifier/hg_cuckoo_insert.sv
formal/classifier/hg_cuckoo_harness.sv

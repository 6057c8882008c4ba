[options]
mode bmc
# bounded proof, 32 cycles from any consistent starting table: one insertion
# with a four-move path takes 28 cycles when the read ports are free
depth 32

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I rtl/include --top hg_cuckoo_harness hg_pkg.sv hg_cuckoo_pkg.sv hg_cuckoo_insert.sv hg_cuckoo_harness.sv
prep -top hg_cuckoo_harness

[files]
rtl/include/hg_assert.svh rtl/include/hg_assert.svh
rtl/pkg/hg_pkg.sv
rtl/classifier/hg_cuckoo_pkg.sv
rtl/classifier/hg_cuckoo_insert.sv
formal/classifier/hg_cuckoo_harness.sv

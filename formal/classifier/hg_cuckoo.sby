[tasks]
prove
cover

[options]
# Unbounded, by k-induction at depth 4 from any consistent starting table.
# The harness keeps the table consistent apart from the old copy that a move
# leaves behind, ties the path registers to the slots that the moves write,
# and ties every read to the bucket it returns (the h_ invariants). They are
# proved together with the properties and the insertion engine's own
# assertions. The covers reach a present key moved
# by another insertion and then looked up (step 12) and an insertion with a
# four-move path (step 24).
prove: mode prove
prove: depth 4
prove: timeout 3600
cover: mode cover
cover: depth 32
cover: timeout 3600

[engines]
prove: smtbmc bitwuzla
cover: btor btormc

[script]
read_slang --no-synthesis-define -D FORMAL -I rtl/include --top hg_cuckoo_harness hg_pkg.sv hg_cuckoo_pkg.sv hg_cuckoo_insert.sv hg_cuckoo_harness.sv
prep -top hg_cuckoo_harness

[files]
rtl/include/hg_assert.svh rtl/include/hg_assert.svh
rtl/pkg/hg_pkg.sv
rtl/classifier/hg_cuckoo_pkg.sv
rtl/classifier/hg_cuckoo_insert.sv
formal/classifier/hg_cuckoo_harness.sv

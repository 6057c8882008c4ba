[tasks]
bmc
cover

[options]
# Bounded, 32 cycles from reset. The last release of a two-destination
# frame is first reached at step 28 and its count completes two cycles
# later, when the frame's cells are queued to return, so the depth covers
# a multicast frame from its first beat to the return of its cells. The
# assertions of the buffer units are checked to the same depth.
#
# There is no induction. At depth 12 it fails first at a_cells_in_range,
# from a state in which the free lists hand out a cell number beyond the
# 16 cells. A proof would need every cell tied to exactly one place (a free
# list in the link RAM, the prefetch FIFO, a pop in flight, a chain being
# written, a frame of the harness or the return path), with the list
# lengths equal to the counts over both copies of the link RAM. Those
# invariants are not written, and abc pdr left outputs undecided after 20
# minutes.
bmc: mode bmc
bmc: depth 32
bmc: timeout 3600
cover: mode cover
cover: depth 32
cover: timeout 3600

[engines]
bmc: smtbmc yices
# btormc finds the five covers in under a minute, smtbmc in about ten
cover: btor btormc

[script]
read_slang --no-synthesis-define -DFORMAL -I. --top hg_buffer_formal hg_pkg.sv hg_secded_pkg.sv hg_ram_1r1w.sv hg_secded_enc.sv hg_secded_dec.sv hg_buffer_arbiter.sv hg_buffer_admission.sv hg_free_lists.sv hg_cell_links.sv hg_buffer_write.sv hg_buffer_read.sv hg_buffer_release.sv hg_buffer_manager.sv hg_buffer_formal.sv
prep -top hg_buffer_formal

[files]
rtl/include/hg_assert.svh
rtl/pkg/hg_pkg.sv
rtl/common/hg_secded_pkg.sv
rtl/common/hg_ram_1r1w.sv
rtl/common/hg_secded_enc.sv
rtl/common/hg_secded_dec.sv
rtl/buffer/hg_buffer_arbiter.sv
rtl/buffer/hg_buffer_admission.sv
rtl/buffer/hg_free_lists.sv
rtl/buffer/hg_cell_links.sv
rtl/buffer/hg_buffer_write.sv
rtl/buffer/hg_buffer_read.sv
rtl/buffer/hg_buffer_release.sv
rtl/buffer/hg_buffer_manager.sv
formal/buffer/hg_buffer_formal.sv

[options]
mode bmc
depth 29

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I. --top hg_buffer_formal hg_pkg.sv hg_secded_pkg.sv hg_ram_1r1w.sv hg_secded_enc.sv hg_secded_dec.sv hg_buffer_arbiter.sv hg_buffer_admission.sv hg_free_lists.sv hg_cell_links.sv hg_buffer_write.sv hg_buffer_read.sv hg_buffer_release.sv hg_buffer_manager.sv hg_buffer_formal.sv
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

`verilator_config

// only rtl/ and the cover points of hg_tb_cover.sv are reported, and the
// counters in the rest of the testbench slow every coverage run by about 5%
coverage_off -file "*dv/tb/hg_tb_top.sv"
coverage_off -file "*dv/tb/hg_tb_pkg.sv"
coverage_off -file "*dv/tb/*.svh"
coverage_off -file "*dv/tb/hg_*_if.sv"
coverage_off -file "*dv/tb/hg_tb_*_check.sv"
coverage_off -file "*dv/tb/hg_tb_backdoor.sv"

set core_period 1739
set xgmii_period 6400

# Reset trees are unbuffered until placement, so recovery and removal are
# left untimed while this file is read directly (synthesis and the
# post-synthesis reports). The copy the flow writes after synthesis does not
# carry this setting, so floorplan onwards times them again.
set ::sta_recovery_removal_checks_enabled 0

# clocks
set clock_names {}
set clock_groups {}
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {$name eq "clk_core_i" || $name eq "clk_i"} {
    create_clock -name core -period $core_period $port
  } elseif {$name eq "clk_tx_i"} {
    create_clock -name tx -period $xgmii_period $port
  } elseif {[regexp {^clk_rx_i(\[([0-9]+)\])?$} $name match subscript index]} {
    create_clock -name rx[expr {$index eq "" ? 0 : $index}] -period $xgmii_period $port
  } else {
    continue
  }
  lappend clock_names $name
}
foreach clock [all_clocks] {
  lappend clock_groups -group [get_name $clock]
}

# every crossing goes through a gray-coded pointer or count, or an
# hg_sync_cell, each built for an asynchronous launch
if {[llength $clock_groups] > 2} {
  set_clock_groups -asynchronous {*}$clock_groups
}

# port delays, each port against the clock of its own domain
proc hg_port_clock {name} {
  if {[regexp {^xgmii_rx([dc])_i\[([0-9]+)\]$} $name match kind bit]} {
    set lanes [expr {$kind eq "d" ? 64 : 8}]
    return rx[expr {$bit / $lanes}]
  }
  if {[regexp {^(rst_rx_ni|rx_count_gray_o)(\[([0-9]+)\])?$} $name match bus subscript bit]} {
    return [expr {$bus eq "rst_rx_ni" && $bit ne "" ? "rx$bit" : "rx0"}]
  }
  if {[regexp {^(xgmii_tx[dc]_o|tx_count_i|rst_tx_ni)(\[|$)} $name]} {
    return tx
  }
  return core
}

set delay_min_input 0.03
set delay_max 0.20
set delay_min_output -0.01
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {[lsearch -exact $clock_names $name] >= 0} {
    continue
  }
  set clock [hg_port_clock $name]
  set period [get_property [get_clocks $clock] period]
  if {[get_property $port direction] eq "input"} {
    set_input_delay -clock $clock -max [expr {$delay_max * $period}] $port
    set_input_delay -clock $clock -min [expr {$delay_min_input * $period}] $port
  } else {
    set_output_delay -clock $clock -max [expr {$delay_max * $period}] $port
    set_output_delay -clock $clock -min [expr {$delay_min_output * $period}] $port
  }
}

# The raw resets of the whole design assert asynchronously and are released
# through hg_reset_sync in their own domain.
if {[current_design] eq "hg_top"} {
  set_false_path -from [get_ports {rst_core_ni rst_tx_ni rst_rx_ni*}]
}

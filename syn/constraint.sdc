set core_period 1739
set xgmii_period 6400

# Reset trees are unbuffered until placement, so recovery and removal are
# left untimed while this file is read directly (synthesis and the
# post-synthesis reports). The copy the flow writes after synthesis does not
# carry this setting, so floorplan onwards times them again.
set ::sta_recovery_removal_checks_enabled 0

# clocks
set clock_names {}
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

# Every crossing between clocks is a gray-coded pointer or count, or the
# input of an hg_sync_cell, and the pulse synchronizers' toggle clear. Each
# crossing path is limited to the shorter period of its two clocks, data path
# only, so the bits of a gray code arrive within one sampling period of each
# other. Hold is not checked across clocks, because the capture edge has no
# fixed relation to the launch edge.
foreach launch [all_clocks] {
  foreach capture [all_clocks] {
    if {$launch eq $capture} {
      continue
    }
    set limit [expr {min([get_property $launch period], [get_property $capture period])}]
    set_max_delay -ignore_clock_latency -from $launch -to $capture $limit
    set_false_path -hold -from $launch -to $capture
  }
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

# The flops on the far side of every port hang on the same balanced clock
# tree as the block's own, so port delays count from the clock's arrival at
# one of the block's flops of that clock. With ideal clocks this is the
# clock edge itself. Without it, a propagated clock would time every port
# path against an external flop with no insertion delay.
proc hg_reference_pin {clock} {
  foreach pin [all_registers -clock $clock -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if {![string match fake* [get_property $cell ref_name]]} {
      return $pin
    }
  }
  return {}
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
  if {![info exists reference($clock)]} {
    set pin [hg_reference_pin $clock]
    set reference($clock) [expr {$pin eq "" ? {} : [list -reference_pin $pin]}]
  }
  set options [list -clock $clock {*}$reference($clock)]
  if {[get_property $port direction] eq "input"} {
    set_input_delay {*}$options -max [expr {$delay_max * $period}] $port
    set_input_delay {*}$options -min [expr {$delay_min_input * $period}] $port
  } else {
    set_output_delay {*}$options -max [expr {$delay_max * $period}] $port
    set_output_delay {*}$options -min [expr {$delay_min_output * $period}] $port
  }
}

# The raw resets of the whole design only clear the flops of hg_reset_sync,
# whose release is taken again in the reset's own domain, so they are not
# timed. A unit's reset input comes from such a synchronizer and is timed.
if {[current_design] eq "hg_top"} {
  set_false_path -from [get_ports {rst_core_ni rst_tx_ni rst_rx_ni*}]
}

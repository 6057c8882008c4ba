set root $::env(HG_ROOT)
set files {}
set incdirs {}
set handle [open "$root/rtl/hg_top.f" r]
foreach line [split [read $handle] "\n"] {
  set line [string trim [string map [list {${HG_ROOT}} $root] $line]]
  if {$line eq ""} continue
  if {[string match "+incdir+*" $line]} {
    lappend incdirs -I [string range $line 8 end]
  } else {
    lappend files $line
  }
}
close $handle

# The silicon build reads the register files as black boxes, as synthesis
# sees them through their liberty views, so the checks stop at the macro pins
# and never reach the simulation models.
set build flops
set defines {}
if {[info exists ::env(HG_ELAB_MACROS)]} {
  set build macros
  lappend defines -DHG_RAM_MACROS
  foreach model [lsort [glob $root/syn/models/*.v $root/syn/models/cells/*.v]] {
    yosys read_verilog -lib $model
  }
}

yosys read_slang -DSYNTHESIS {*}$defines {*}$incdirs --top hg_top {*}$files
yosys hierarchy -check -top hg_top
yosys proc
yosys opt_clean

# latches are never intended in this design
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# multiply driven nets and combinational loops; check also reports undriven
# wires, but read_slang ties every undriven bit to x through a buffer, so
# those are found in the netlist below
yosys check -assert

set netlist "$root/build/elab/design_$build.il"
yosys write_rtlil $netlist
set handle [open $netlist r]
set text [read $handle]
close $handle
set undriven [regexp -all -inline -line {cell \$buf \S+\n(?:\s+parameter .*\n)*\s+connect \\A \d+'[01]*x[01x]*\n\s+connect \\Y (\S+)} $text]
if {[llength $undriven] > 0} {
  foreach {match wire} $undriven {
    puts "undriven: $wire"
  }
  error "undriven nets found in the $build build"
}

# ============================================================================
# synth.tcl : Yosys synthesis of one unit to ASAP7
# ============================================================================

set top    $::env(SYN_TOP)
set out    $::env(SYN_OUT)
set lists  $::env(SYN_LIST)
set libs   $::env(SYN_LIBS)
set macros $::env(SYN_MACROS)
set params [expr {[info exists ::env(SYN_PARAMS)] ? $::env(SYN_PARAMS) : ""}]
set units  [expr {[info exists ::env(SYN_BLACKBOX)] ? $::env(SYN_BLACKBOX) : ""}]

# Cells the platform configuration keeps out of synthesis
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------

foreach lib $libs {
  yosys read_liberty -lib -ignore_miss_func $lib
}
foreach lib $::env(SYN_MACRO_LIBS) {
  yosys read_liberty -lib $lib
}

set read_args [list --top $top --keep-hierarchy]
foreach list $lists {
  lappend read_args -f $list
}
foreach macro [concat $macros $units] {
  lappend read_args --blackboxed-module $macro
}
foreach param $params {
  lappend read_args -G $param
}
yosys read_slang {*}$read_args
yosys hierarchy -check -top $top

# Port-only models of the unit blackboxes, with the widths the top gives them
foreach unit $units {
  yosys select =$unit
  yosys write_verilog -noattr -blackboxes -selected $out/$unit.stub.v
  yosys select -clear
}

# ----------------------------------------------------------------------------
# Generic synthesis
# ----------------------------------------------------------------------------

# Each module is synthesized and mapped once, however often it is placed, and
# the design is flattened only after mapping. This keeps ABC's problems small
# and gives a cell count per module.
yosys synth -top $top -noabc
yosys opt_clean -purge

# ----------------------------------------------------------------------------
# Technology mapping
# ----------------------------------------------------------------------------

set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
set liberty_args {}
foreach lib $libs {
  lappend liberty_args -liberty $lib
}

# Macro areas, for the statistics only
set stat_args $liberty_args
foreach lib $::env(SYN_MACRO_LIBS) {
  lappend stat_args -liberty $lib
}

set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

yosys dfflibmap {*}$liberty_args {*}$dont_use_args
yosys opt -purge

# No delay target is given to ABC because it would also retime the flops.
yosys abc {*}$liberty_args {*}$dont_use_args -constr $out/abc.constr
yosys setundef -zero
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys opt_clean -purge
yosys tee -q -o $out/modules.txt stat {*}$stat_args -top $top

yosys flatten
yosys opt_clean -purge

# OpenSTA reads no parameters on instances, so the parameters of the unit
# blackboxes are dropped once the units are synthesized to these values.
foreach unit $units {
  yosys tee -q -o $out/params.txt dump t:$unit
  set dump [open $out/params.txt]
  set found [regexp -all -inline -line {^\s*parameter \\(\S+)} [read $dump]]
  close $dump
  foreach {match name} $found {
    yosys setparam -unset $name t:$unit
  }
}

# Flops take the names of the registers they hold, for readable timing reports.
yosys autoname t:*DFF*

# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------

yosys tee -q -o $out/area.txt stat {*}$stat_args
yosys write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
puts "synth $top: netlist in $out/netlist.v, area in $out/area.txt"

# ============================================================================
# elab.tcl : whole-design elaboration checks in Yosys
# ============================================================================

set top    $::env(ELAB_TOP)
set out    $::env(ELAB_OUT)
set lists  $::env(ELAB_LIST)
set macros $::env(ELAB_MACROS)
set params [expr {[info exists ::env(ELAB_PARAMS)] ? $::env(ELAB_PARAMS) : ""}]

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------

set read_args [list --top $top --keep-hierarchy]
foreach list $lists {
  lappend read_args -f $list
}
foreach macro $macros {
  lappend read_args --blackboxed-module $macro
}
foreach param $params {
  lappend read_args -G $param
}
yosys read_slang {*}$read_args
yosys hierarchy -check -top $top
if {$params ne ""} {
  puts "elab $top: top-level parameters $params"
}
yosys tee -q -o $out/modules.txt select -list-mod {*}
set module_count [llength [split [string trim [read [open $out/modules.txt]]] \n]]
puts "elab $top: parsed and linked $module_count modules (one per parameter set)"
puts "elab $top: macros read as blackboxes: $macros"

# ----------------------------------------------------------------------------
# Latches
# ----------------------------------------------------------------------------

yosys proc
yosys tee -q -o $out/latches.txt select -list {t:$*latch*} {t:$_DLATCH*} {t:$sr} {t:$_SR_*}
set latches [string trim [read [open $out/latches.txt]]]
if {$latches ne ""} {
  puts "elab $top: latches after proc:\n$latches"
  error "latch found"
}
puts "elab $top: no latch after proc"

# ----------------------------------------------------------------------------
# Loops and drivers
# ----------------------------------------------------------------------------

yosys flatten
yosys opt_clean
yosys tee -q -o $out/check.txt check
set report [read [open $out/check.txt]]
if {![regexp {Found and reported 0 problems} $report]} {
  puts $report
  error "check found problems"
}
puts "elab $top: no combinational loop, undriven or multiply driven net"

# ----------------------------------------------------------------------------
# Interrupt output
# ----------------------------------------------------------------------------
# irq is taken on another clock, so it must leave one flop behind only the
# reset gate of hic_cfg, whose own flop rises only in a cycle in which the
# irq flop is held at 0. The cone stops at flop data inputs.
set irq_cone {o:irq %ci*:-$dff[D]}
yosys tee -q -o $out/irq_flops.txt select -list t:\$dff {*}$irq_cone %i
yosys tee -q -o $out/irq_cells.txt select -list t:* {*}$irq_cone %i
yosys tee -q -o $out/irq_inputs.txt select -list i:* {*}$irq_cone %i
set irq_flops  [split [string trim [read [open $out/irq_flops.txt]]] \n]
set irq_cells  [split [string trim [read [open $out/irq_cells.txt]]] \n]
set irq_inputs [lsort [lmap name [split [string trim [read [open $out/irq_inputs.txt]]] \n] {
  lindex [split $name /] end
}]]
set irq_kinds [lsort [lmap name $irq_flops {regsub {.*\$driver\$} $name {}}]]
if {$irq_kinds ne {irq_reg released_reg} || [llength $irq_cells] > 4 ||
    $irq_inputs ne {clk rst_n}} {
  puts "elab $top: irq cone flops:\n[join $irq_flops \n]\ncells:\n[join $irq_cells \n]"
  puts "inputs: $irq_inputs"
  error "irq is not one flop behind the reset gate"
}
puts "elab $top: irq leaves one flop behind the reset gate"

# ============================================================================
# pnr_check.tcl : sign-off checks of one routed layout
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "pnr_check: $spef is missing"
}
read_spef $spef
set_propagated_clock [all_clocks]

set results {}
proc check {name value pass} {
  lappend ::results [format "%-16s %14s  %s" $name $value [expr {$pass ? "pass" : "FAIL"}]]
  return $pass
}

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------

# A signal net with two or more terminals and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terms >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set ok [check unrouted_nets $unrouted [expr {$unrouted == 0}]]

# The router's report lists every violation left after its last iteration.
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  set file [open $drc_report]
  set text [read $file]
  close $file
  set drc [regexp -all -line {^\s*violation type:} $text]

  # A report with text but no violation line is not understood.
  if {$drc == 0 && [string trim $text] ne ""} {
    set drc unparsed
  }
  set ok [expr {[check route_drc $drc [expr {$drc eq "0"}]] && $ok}]
} else {
  set ok [expr {[check route_drc missing 0] && $ok}]
}

# ----------------------------------------------------------------------------
# Timing at each corner
# ----------------------------------------------------------------------------

foreach scene $::env(CORNERS) {
  set handle [sta::find_scene $scene]
  foreach {kind min_max} {setup max hold min} {
    set slack [expr {[sta::worst_slack_scene $handle $min_max] * 1e12}]
    set ok [expr {[check "${kind}_ws_$scene" [format %.1f $slack] [expr {$slack >= 0}]] && $ok}]
  }
  report_checks -path_delay max -scenes $scene -group_path_count 5 -digits 1 \
    > $::env(REPORTS_DIR)/hic_setup_$scene.rpt
  report_checks -path_delay min -scenes $scene -group_path_count 5 -digits 1 \
    > $::env(REPORTS_DIR)/hic_hold_$scene.rpt
}

# ----------------------------------------------------------------------------
# Result
# ----------------------------------------------------------------------------

lappend results "result           [expr {$ok ? "pass" : "FAIL"}]"
set summary [open $::env(REPORTS_DIR)/hic_check.txt w]
puts $summary "layout           $::env(FLOW_VARIANT) ($::env(DESIGN_NAME))"
puts $summary [join $results "\n"]
close $summary
puts [join $results "\n"]
exit [expr {$ok ? 0 : 1}]

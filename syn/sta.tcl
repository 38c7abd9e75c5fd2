# ============================================================================
# sta.tcl : OpenSTA timing of a synthesized unit
# ============================================================================

set top $::env(SYN_TOP)
set out $::env(SYN_OUT)

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------

# The ASAP7 libraries have timing groups on output pins, which OpenSTA reports
# once per cell.
suppress_msg 1212

# Standard cells first, so picoseconds are the units of the constraints.
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
foreach lib $::env(SYN_MACRO_LIBS) {
  read_liberty $lib
}
set netlists [expr {[info exists ::env(SYN_NETLISTS)] ? $::env(SYN_NETLISTS) : "$out/netlist.v"}]
foreach netlist $netlists {
  read_verilog $netlist
}
link_design -no_black_boxes $top
read_sdc [file join [file dirname [info script]] hic.sdc]

# ----------------------------------------------------------------------------
# Path groups
# ----------------------------------------------------------------------------

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
group_path -name reg2reg -from [all_registers] -to [all_registers]
group_path -name in2reg  -from $data_inputs    -to [all_registers]
group_path -name reg2out -from [all_registers] -to [all_outputs]
group_path -name in2out  -from $data_inputs    -to [all_outputs]

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out/paths_max.txt
report_checks -path_delay min -group_path_count 5 -digits 1 > $out/paths_min.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators \
  > $out/drv.txt

set summary [open $out/summary.txt w]
puts $summary "unit        $top"
puts $summary "period_ps   3000"
puts $summary "wns_ps      [sta::format_time [sta::worst_slack_cmd max] 1]"
puts $summary "tns_ps      [sta::format_time [sta::total_negative_slack_cmd max] 1]"
puts $summary "hold_ws_ps  [sta::format_time [sta::worst_slack_cmd min] 1]"
close $summary

report_checks -path_delay max -group_path_count 1 -format end -digits 1
report_wns
report_tns
puts [read [open $out/summary.txt]]

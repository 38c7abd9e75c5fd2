# ============================================================================
# pnr_hooks.tcl : hold repair buffer limit of the layout flow
# ============================================================================

if {[info procs hic_stock_repair_timing] eq ""} {
  rename repair_timing_helper hic_stock_repair_timing
  proc repair_timing_helper {args} {
    hic_stock_repair_timing {*}$args -max_buffer_percent 100
  }
}

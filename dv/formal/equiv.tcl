# ============================================================================
# equiv.tcl : induction proof of a mutant against the original unit
# ============================================================================

set top       $::env(EQUIV_TOP)
set params    $::env(EQUIV_PARAMS)
set define    $::env(EQUIV_DEFINE)
set gold_list $::env(EQUIV_GOLD_LIST)
set gate_list $::env(EQUIV_GATE_LIST)
set port      $::env(EQUIV_PORT)
set blacklist $::env(EQUIV_BLACKLIST)
set depth     $::env(EQUIV_DEPTH)
set memories  $::env(EQUIV_MEMORIES)

# ----------------------------------------------------------------------------
# Both copies
# ----------------------------------------------------------------------------

# Each copy is flattened and renamed before the other is read, because both
# hold the same module names.
proc read_copy {list name} {
  global top params define memories
  set read_args [list --top $top -D$define -f $list -f rtl/macro.f dv/formal/hic_equiv_fv.sv]
  foreach param $params {
    lappend read_args -G $param
  }
  yosys read_slang {*}$read_args
  yosys hierarchy -check -top $top
  yosys proc
  yosys flatten
  yosys setattr -set keep 1 w:u_equiv_*.qualified
  if {$memories eq "map"} {
    yosys memory_map
  } else {
    yosys memory_collect
  }
  yosys opt_clean
  yosys rename $top $name
}

read_copy $gold_list gold
yosys design -stash gold_design
read_copy $gate_list gate
yosys design -copy-from gold_design -as gold gold

# The raw port is compared through its qualified copy only
if {$port ne "-"} {
  yosys delete -port gold/w:$port gate/w:$port
}

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------

# Every signal of the same name is matched, except the raw values that the
# mutant may change while they are not read. Undefined constants are set to
# zero in both copies, so both resolve them alike. Memories that are too
# large to map to flops are kept whole, and the structural pass merges the
# two copies of each, which then needs no proof.
yosys setundef -zero
if {$blacklist ne ""} {
  yosys equiv_make -blacklist $blacklist gold gate equiv
} else {
  yosys equiv_make gold gate equiv
}
yosys hierarchy -top equiv
yosys equiv_struct
yosys equiv_simple -seq $depth
yosys equiv_induct -seq $depth
yosys tee -o $::env(EQUIV_OUT)/status.txt equiv_status
yosys equiv_status -assert

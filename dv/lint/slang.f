// ============================================================================
// slang.f : slang options for lint of each variant
// ============================================================================

// Every warning group, and any warning fails the build
-Weverything
-Werror
--error-limit=0

// ----------------------------------------------------------------------------
// Waivers
// ----------------------------------------------------------------------------

// Verilog-2005 sizes arithmetic between a vector and an integer by its context, as the RTL intends
-Wno-arith-op-mismatch

// Unused and unconnected signals are waived one by one in hic.vlt, and this slang release has no per-signal waiver
-Wno-unused-net
-Wno-unused-port
-Wno-unused-but-set-net
-Wno-empty-output-connection

// ============================================================================
// hic.vlt : Verilator lint waivers, one reason each
// ============================================================================

`verilator_config

// ----------------------------------------------------------------------------
// Far tier
// ----------------------------------------------------------------------------

// Variant N has no far port, so its top leaves the far outputs of the core open
lint_off -rule PINCONNECTEMPTY -file "*/hic_top_n.v" -match "*'m_far_*"

// The far master (hic_far) is not built in this landing, so no unit reads the far port inputs
lint_off -rule UNUSEDSIGNAL -file "*/hic_core.v" -match "*'m_far_*"

// ----------------------------------------------------------------------------
// Geometry of units not built in this landing
// ----------------------------------------------------------------------------

// Bitmap bases belong to the allocator (hic_alloc), which is not built in this landing
lint_off -rule UNUSEDSIGNAL -file "*/hic_core.v" -match "*'cfg_cbmp_base'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_core.v" -match "*'cfg_fbmp_base'"

// Pool size and limit belong to the allocator and migration engine, not built in this landing
lint_off -rule UNUSEDSIGNAL -file "*/hic_core.v" -match "*'cfg_mgd_chunks'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_core.v" -match "*'cfg_pool_limit'"

// Far region geometry belongs to the far master and allocator, not built in this landing
lint_off -rule UNUSEDSIGNAL -file "*/hic_core.v" -match "*'cfg_far_base'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_core.v" -match "*'cfg_far_frames'"

// ----------------------------------------------------------------------------
// Host and register ports
// ----------------------------------------------------------------------------

// APB protection is ignored, and the byte offset and the unmapped top bits of a write select nothing
lint_off -rule UNUSEDSIGNAL -file "*/hic_cfg.v" -match "*'s_apb_paddr'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_cfg.v" -match "*'s_apb_pwdata'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_cfg.v" -match "*'s_apb_pprot'*"

// Every downstream read is one beat, so RLAST carries nothing the arbiter needs
lint_off -rule UNUSEDSIGNAL -file "*/hic_arb.v" -match "*'m0_rlast'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_arb.v" -match "*'m1_rlast'*"

// ----------------------------------------------------------------------------
// Status outputs read only by the bound checkers
// ----------------------------------------------------------------------------

// Lane queue full flags, kept from overflow by the dq_ready admission rule
lint_off -rule UNUSEDSIGNAL -file "*/hic_arb_port.v" -match "*'rd_full'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_arb_port.v" -match "*'wr_full'*"

// Metadata queue occupancy, checked against its bound by the arbiter checker
lint_off -rule UNUSEDSIGNAL -file "*/hic_arb_port.v" -match "*'meta_rd_count'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_arb_port.v" -match "*'meta_wr_count'*"

// Credit counters per class, checked against their reservations by the arbiter checker
lint_off -rule UNUSEDSIGNAL -file "*/hic_arb_port.v" -match "*'rd_outstanding'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_arb_port.v" -match "*'rd_shared_used'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_arb_port.v" -match "*'wr_outstanding'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_arb_port.v" -match "*'wr_shared_used'*"

// Output stage and write data queue status, checked by the arbiter checker
lint_off -rule UNUSEDSIGNAL -file "*/hic_arb_port.v" -match "*'stage_full'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_arb_port.v" -match "*'wdata_count'*"

// Write order and line queue status, checked by the port checker
lint_off -rule UNUSEDSIGNAL -file "*/hic_port_wr.v" -match "*'order_count'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_port_wr.v" -match "*'line_full'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_port_wr.v" -match "*'line_count'*"

// Park list and bank pipeline status, checked by the metadata cache checker
lint_off -rule UNUSEDSIGNAL -file "*/hic_mcache.v" -match "*'park_slot_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mcache.v" -match "*'park_occupied'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mcache.v" -match "*'park_waiting'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mcache.v" -match "*'bank_hit_ways'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mcache.v" -match "*'bank_fill_in_s2'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mcache.v" -match "*'bank_lookup_admit'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mcache.v" -match "*'bank_fill_overwrite'*"

// ----------------------------------------------------------------------------
// Entry fields not used in this landing
// ----------------------------------------------------------------------------

// Dispatch decodes the state and frame of an entry, and the other fields serve later units
lint_off -rule UNUSEDSIGNAL -file "*/hic_lock.v" -match "*'entry'*"

// ----------------------------------------------------------------------------
// Response codes
// ----------------------------------------------------------------------------

// EXOKAY counts as OKAY, so only bit 1 of a metadata response is read
lint_off -rule UNUSEDSIGNAL -file "*/hic_mcache_wbuf.v" -match "*'mbr_resp'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mcache_mshr.v" -match "*'mrr_resp'*"

// ----------------------------------------------------------------------------
// Decompressor queues
// ----------------------------------------------------------------------------

// The step queue needs only its full flag, and the line queue's room is read
// through its count
lint_off -rule UNUSEDSIGNAL -file "*/hic_decomp_exec.v" -match "*'rec_count'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_decomp_exec.v" -match "*'out_full'*"

// ----------------------------------------------------------------------------
// Compressor queues
// ----------------------------------------------------------------------------

// FIFO status read only by the bound FIFO checker
lint_off -rule UNUSEDSIGNAL -file "*/hic_comp_engine.v" -match "*'seq_count'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_comp_engine.v" -match "*'out_full'*"

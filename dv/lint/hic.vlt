// ============================================================================
// hic.vlt : Verilator lint waivers, one reason each
// ============================================================================

`verilator_config

// ----------------------------------------------------------------------------
// Far tier
// ----------------------------------------------------------------------------

// Variant N has no far port, so its top leaves the far outputs of the core open
lint_off -rule PINCONNECTEMPTY -file "*/hic_top_n.v" -match "*'m_far_*"

// Variant N builds no far master, so no unit reads the far port inputs
lint_off -rule UNUSEDSIGNAL -file "*/hic_core.v" -match "*'m_far_*"

// Variant N builds no far master, so the far region base is not read
lint_off -rule UNUSEDSIGNAL -file "*/hic_core.v" -match "*'cfg_far_base'"

// Variant N builds no far master, so nothing reads the lock table's demand far lane
lint_off -rule UNUSEDSIGNAL -file "*/hic_core.v" -match "*'fh_valid'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_core.v" -match "*'fh_write'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_core.v" -match "*'fh_addr'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_core.v" -match "*'fh_line'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_core.v" -match "*'fh_tag'"

// Variant N builds no far line queue, so its inputs in the lock table are not read
lint_off -rule UNUSEDSIGNAL -file "*/hic_lock.v" -match "*'fh_ready'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_lock.v" -match "*'far_push'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_lock.v" -match "*'far_data'"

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

// Job and far line queue full flags, kept from overflow by the room admission rule of the lock lanes
lint_off -rule UNUSEDSIGNAL -file "*/hic_lock_merge.v" -match "*'full'*"

// Metadata queue occupancy, checked against its bound by the arbiter checker
lint_off -rule UNUSEDSIGNAL -file "*/hic_arb_port.v" -match "*'meta_rd_count'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_arb_port.v" -match "*'meta_wr_count'*"

// Credit counters per class, checked against their reservations by the arbiter checker
lint_off -rule UNUSEDSIGNAL -file "*/hic_arb_port.v" -match "*'rd_outstanding'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_arb_port.v" -match "*'rd_shared_used'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_arb_port.v" -match "*'wr_outstanding'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_arb_port.v" -match "*'wr_shared_used'*"

// W queue and W output FIFO status, checked by the arbiter checker
lint_off -rule UNUSEDSIGNAL -file "*/hic_arb_port.v" -match "*'w_out_full'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_arb_port.v" -match "*'w_queue_count'*"

// Write order queue status, checked by the port checker
lint_off -rule UNUSEDSIGNAL -file "*/hic_port_wr.v" -match "*'order_count'*"

// Park list and bank pipeline status, checked by the metadata cache checker
lint_off -rule UNUSEDSIGNAL -file "*/hic_mcache.v" -match "*'park_slot_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mcache.v" -match "*'park_waiting'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mcache.v" -match "*'bank_hit_ways'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mcache.v" -match "*'bank_fill_in_s2'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mcache.v" -match "*'bank_lookup_admit'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mcache.v" -match "*'bank_fill_overwrite'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mcache.v" -match "*'bank_fresh_held'*"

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

// FIFO status read only by the bound FIFO checker, because the room of the
// sequence and line queues is read through their counts
lint_off -rule UNUSEDSIGNAL -file "*/hic_comp_engine.v" -match "*'queue_full'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_comp_engine.v" -match "*'out_full'*"

// ----------------------------------------------------------------------------
// Core pins of units not yet wired together
// ----------------------------------------------------------------------------

// No unit sends records for tag resolution yet (ir_valid is tied low), so the result is left open
lint_off -rule PINCONNECTEMPTY -file "*/hic_core.v" -match "*'ir_res'"

// The walker and the heat unit only read metadata, so their write channels are tied idle
lint_off -rule PINCONNECTEMPTY -file "*/hic_core.v" -match "*'walk_mw_ready'"
lint_off -rule PINCONNECTEMPTY -file "*/hic_core.v" -match "*'walk_mbr_valid'"
lint_off -rule PINCONNECTEMPTY -file "*/hic_core.v" -match "*'heat_mw_ready'"
lint_off -rule PINCONNECTEMPTY -file "*/hic_core.v" -match "*'heat_mbr_valid'"

// The far master's idle flag is not yet part of the core idle status
lint_off -rule PINCONNECTEMPTY -file "*/hic_core.v" -match "*'far_idle'"

// Variant N builds no far master, so nothing reads the migration engine's far line port
lint_off -rule UNUSEDSIGNAL -file "*/hic_core.v" -match "*'fq_valid'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_core.v" -match "*'fq_write'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_core.v" -match "*'fq_addr'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_core.v" -match "*'fq_slot'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_core.v" -match "*'fq_data'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_core.v" -match "*'fqr_ready'"

// Variant N builds no far master, so the copy engine's far branch and its fq_ready are not built,
// and nothing pops the far read queue
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy_write.v" -match "*'fq_ready'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy_write.v" -match "*'frq_empty'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy_write.v" -match "*'frq_addr'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy_write.v" -match "*'frq_slot'"

// ----------------------------------------------------------------------------
// Shared record fields read elsewhere
// ----------------------------------------------------------------------------

// Each policy enable is read by its own unit, and the lock table reads only the promote enable
lint_off -rule UNUSEDSIGNAL -file "*/hic_lock.v" -match "*'pol_en'*"

// The migration context reads only the demote and far demote enables
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_ctx.v" -match "*'pol_en'*"

// An entry stamp holds only the low byte of the epoch
lint_off -rule UNUSEDSIGNAL -file "*/hic_lock.v" -match "*'epoch'*"

// Every operation writes back a state of its own choosing, so the old state field of an entry is not read
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_ctx.v" -match "*'e'*"

// An ACQUIRE result is judged by its heat, stamp, length and incompressible flag only
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_ctx.v" -match "*'lane_entry'*"

// A page move needs only the length and slots of an entry, not its state, heat or stamp
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_dj.v" -match "*'entry'*"

// The walker reads only the state, length and slots of the two decoded entries
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_cmd_walk.v" -match "*'even_payload'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_cmd_walk.v" -match "*'odd_payload'*"

// The walker checks only for double errors, and the corrected payload is all it reads
lint_off -rule PINCONNECTEMPTY -file "*/hic_mig_cmd_walk.v" -match "*'raw_payload'"
lint_off -rule PINCONNECTEMPTY -file "*/hic_mig_cmd_walk.v" -match "*'any_error'"
lint_off -rule PINCONNECTEMPTY -file "*/hic_mig_cmd_walk.v" -match "*'single_error'"

// The walker's read sources fit in the low bits of the source field
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_cmd_walk.v" -match "*'wmr_src'*"

// A bitmap line is named by the high bits of a bit index, so the bit within the line is not read
lint_off -rule UNUSEDSIGNAL -file "*/hic_alloc.v" -match "*'bit_index'*"

// Allocation answers return in request order through the route queue, which names the context, so the pool is not read
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_ctx.v" -match "*'ar_pool'"

// The far frame count is a contract port of the command block, for the far tier checks of a later feature
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_cmd.v" -match "*'cfg_far_frames'"

// EXOKAY counts as OKAY, so only bit 1 of a metadata response is read
lint_off -rule UNUSEDSIGNAL -file "*/hic_alloc_engine.v" -match "*'mrr_resp'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_alloc_engine.v" -match "*'mbr_resp'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_cmd_walk.v" -match "*'wmr_resp'*"

// ----------------------------------------------------------------------------
// Migration and lock queues
// ----------------------------------------------------------------------------

// Queue status the unit does not need, checked by the FIFO checker bound to every hic_fifo
lint_off -rule UNUSEDSIGNAL -file "*/hic_arb_port.v" -match "*'mig_rd_count'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_arb_port.v" -match "*'mig_wr_count'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_ctx.v" -match "*'route_full'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_ctx.v" -match "*'route_count'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_ctx.v" -match "*'ff_full'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_ctx.v" -match "*'fq_count'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_ctx.v" -match "*'cq_count'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy.v" -match "*'rr_full'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy.v" -match "*'rr_count'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy_write.v" -match "*'wr_full'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy_write.v" -match "*'wr_count'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy_line.v" -match "*'wq_count'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy_line.v" -match "*'dq_count'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy_line.v" -match "*'cq_count'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy_line.v" -match "*'yq_count'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy_line.v" -match "*'kq_count'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy.v" -match "*'co_full'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy.v" -match "*'go_full'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy_line.v" -match "*'mq_count'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy_write.v" -match "*'ws_full'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy_line.v" -match "*'xs_full'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy_line.v" -match "*'cs_full'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy_task.v" -match "*'pf_count'"

// The head slot of the reply queue always holds a tag, so its encoder's found flag repeats fv_valid
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_dj.v" -match "*'head_found'"

// Grants of the round-robin arbiters are one-hot, so the encoder's found flag repeats the request OR
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy.v" -match "*'rd_found'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy.v" -match "*'cl_found'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy_task.v" -match "*'xj_pick_found'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy_task.v" -match "*'cj_pick_found'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy_task.v" -match "*'done_found'"

// Walker queue full flags, checked by the command block checker
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_cmd_walk.v" -match "*'even_full'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_cmd_walk.v" -match "*'odd_full'"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_cmd_walk.v" -match "*'fix_full'"

// ----------------------------------------------------------------------------
// Reduced block
// ----------------------------------------------------------------------------

// Slot numbers keep the full width of the downstream ID, and a copier with fewer than 64 slots reads only their low bits
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy.v" -match "*'grr_slot'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy.v" -match "*'gbr_slot'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy.v" -match "*'fqr_slot'*"
lint_off -rule UNUSEDSIGNAL -file "*/hic_mig_copy.v" -match "*'fqb_slot'*"

[tasks]
table
dirty
hold
deadline

[options]
table: mode prove
dirty: mode prove
hold: mode prove
deadline: mode bmc
deadline: depth 24

[engines]
table: abc pdr
dirty: abc pdr
hold: abc pdr
deadline: smtbmc yices

[script]
table: read_slang --top hic_lock_table_fv -I. hic_prefix_or.v hic_rr_arb.v hic_ram_1r1w.v hic_lock_table.v hic_lock_hold.v hic_lock_fv.sv
dirty: read_slang --top hic_lock_dirty_fv -I. hic_prefix_or.v hic_rr_arb.v hic_ram_1r1w.v hic_lock_table.v hic_lock_hold.v hic_lock_fv.sv
hold: read_slang --top hic_lock_hold_fv -I. hic_prefix_or.v hic_rr_arb.v hic_ram_1r1w.v hic_lock_table.v hic_lock_hold.v hic_lock_fv.sv
deadline: read_slang --top hic_lock_deadline_fv -I. hic_prefix_or.v hic_rr_arb.v hic_ram_1r1w.v hic_lock_table.v hic_lock_hold.v hic_lock_fv.sv
table: prep -top hic_lock_table_fv
dirty: prep -top hic_lock_dirty_fv
hold: prep -top hic_lock_hold_fv
deadline: prep -top hic_lock_deadline_fv
# The x bits that techmap gives out-of-range part-selects become free
# inputs, so a proof holds for every value they could take.
flatten
techmap
setundef -anyseq

[files]
rtl/hic_defs.vh
rtl/hic_prefix_or.v
rtl/hic_rr_arb.v
rtl/hic_ram_1r1w.v
rtl/hic_lock_table.v
rtl/hic_lock_hold.v
dv/formal/hic_lock_fv.sv

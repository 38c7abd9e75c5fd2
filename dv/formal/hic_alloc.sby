[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 10
prove: mode prove

[engines]
bmc: btor btormc
prove: abc pdr

[script]
read_slang --top hic_alloc_fv -I. hic_fifo.v hic_prefix_or.v hic_rr_arb.v hic_alloc_engine.v hic_alloc.v hic_alloc_fv.sv
prep -top hic_alloc_fv
flatten
memory_map
opt -fast
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/hic_defs.vh
rtl/hic_fifo.v
rtl/hic_prefix_or.v
rtl/hic_rr_arb.v
rtl/hic_alloc_engine.v
rtl/hic_alloc.v
dv/formal/hic_alloc_fv.sv

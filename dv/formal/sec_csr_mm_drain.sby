# The bmc task checks every property to depth 12, the stall bound and the
# write answered after its last beat among them. The prove task proves the
# rest unbounded by k-induction over the harness invariants.
[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 12
prove: mode prove
prove: depth 8

[engines]
bmc: smtbmc yices
prove: smtbmc bitwuzla

[script]
bmc: read_slang -I . --top sec_csr_mm_formal -G DRAIN=1 -G BOUNDED=1 -G STRENGTHEN=0 sec_csr_mm.v sec_csr_hold.v sec_csr_cmd.v sec_csr_reply.v sec_csr_fifo.v sec_csr_stage.v sec_csr_map.v sec_csr_mm_formal.sv
prove: read_slang -I . --top sec_csr_mm_formal -G DRAIN=1 -G BOUNDED=0 -G STRENGTHEN=1 sec_csr_mm.v sec_csr_hold.v sec_csr_cmd.v sec_csr_reply.v sec_csr_fifo.v sec_csr_stage.v sec_csr_map.v sec_csr_mm_formal.sv
prep -top sec_csr_mm_formal

[files]
../../rtl/sec_defs.vh
../../rtl/sec_csr_mm.v
../../rtl/sec_csr_hold.v
../../rtl/sec_csr_cmd.v
../../rtl/sec_csr_reply.v
../../rtl/sec_csr_fifo.v
../../rtl/sec_csr_stage.v
../../rtl/sec_csr_map.v
sec_csr_mm_formal.sv

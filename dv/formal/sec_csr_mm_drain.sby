[tasks]
bmc
invariants

[options]
mode bmc
bmc: depth 12
invariants: depth 7

[engines]
smtbmc yices

[script]
bmc: read_slang -I . --top sec_csr_mm_formal -G DRAIN=1 -G BOUNDED=1 -G STRENGTHEN=0 sec_csr_mm.v sec_csr_hold.v sec_csr_cmd.v sec_csr_reply.v sec_csr_fifo.v sec_csr_stage.v sec_csr_map.v sec_csr_mm_formal.sv
invariants: read_slang -I . --top sec_csr_mm_formal -G DRAIN=1 -G BOUNDED=1 -G STRENGTHEN=1 sec_csr_mm.v sec_csr_hold.v sec_csr_cmd.v sec_csr_reply.v sec_csr_fifo.v sec_csr_stage.v sec_csr_map.v sec_csr_mm_formal.sv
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

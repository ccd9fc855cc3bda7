[tasks]
group
ffe
dfe
timing
ingress
regs

[options]
mode prove
~ffe: depth 2
ffe: depth 3

[engines]
smtbmc yices

[script]
group: read_slang -I . --top sec_adapt_group_formal sec_adapt_group.v sec_dither.v sec_dither_carry.v sec_saturation_check.sv sec_adapt_group_formal.sv
ffe: read_slang -I . --top sec_ffe_pair_formal sec_ffe_pair.v sec_dither.v sec_saturation_check.sv sec_ffe_pair_formal.sv
dfe: read_slang -I . --top sec_slicer_bank_formal sec_slicer_bank.v sec_dither.v sec_dither_carry.v sec_saturation_check.sv sec_slicer_bank_formal.sv
timing: read_slang -I . --top sec_timing_formal sec_timing.v sec_saturation_check.sv sec_timing_formal.sv
ingress: read_slang -I . --top sec_ingress_formal sec_ingress.v sec_saturation_check.sv sec_ingress_formal.sv
regs: read_slang -I . --top sec_csr_regs_formal sec_csr_regs.v sec_saturation_check.sv sec_csr_regs_formal.sv
group: prep -top sec_adapt_group_formal
ffe: prep -top sec_ffe_pair_formal
dfe: prep -top sec_slicer_bank_formal
timing: prep -top sec_timing_formal
ingress: prep -top sec_ingress_formal
regs: prep -top sec_csr_regs_formal

[files]
../../rtl/sec_defs.vh
../../rtl/sec_adapt_group.v
../../rtl/sec_dither.v
../../rtl/sec_dither_carry.v
../../rtl/sec_ffe_pair.v
../../rtl/sec_slicer_bank.v
../../rtl/sec_timing.v
../../rtl/sec_ingress.v
../../rtl/sec_csr_regs.v
sec_saturation_check.sv
sec_adapt_group_formal.sv
sec_ffe_pair_formal.sv
sec_slicer_bank_formal.sv
sec_timing_formal.sv
sec_ingress_formal.sv
sec_csr_regs_formal.sv

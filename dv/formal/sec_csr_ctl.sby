[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang -I . --top sec_csr_ctl_formal sec_csr_ctl.v sec_csr_ctl_formal.sv
prep -top sec_csr_ctl_formal

[files]
../../rtl/sec_defs.vh
../../rtl/sec_csr_ctl.v
sec_csr_ctl_formal.sv

# sec_csr_ctl with capture_after_reg loaded from capture_next, against the
# unchanged unit, both in the THP and the DFE build. Paths are taken from the
# top of the tree, where make mutants runs the proof.
[tasks]
thp
dfe

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I . sec_csr_ctl_gold.v
thp: chparam -set THP 1 -set ECHO_TAPS 16 sec_csr_ctl
dfe: chparam -set THP 0 -set ECHO_TAPS 16 sec_csr_ctl
rename sec_csr_ctl sec_csr_ctl_gold
read_verilog -I . sec_csr_ctl.v sec_diag.v sec_diag_source.v sec_ram_1r1w.v
thp: chparam -set THP 1 -set ECHO_TAPS 16 sec_csr_ctl
dfe: chparam -set THP 0 -set ECHO_TAPS 16 sec_csr_ctl
read_verilog -sv -formal -I . m071_capture_claim.sv
prep -top sec_capture_miter

[files]
sec_csr_ctl_gold.v gold/rtl/sec_csr_ctl.v
rtl/sec_defs.vh
rtl/sec_csr_ctl.v
rtl/sec_diag.v
rtl/sec_diag_source.v
rtl/sec_ram_1r1w.v
dv/mutants/proofs/m071_capture_claim.sv

# sec_csr_ctl with capture_after_reg loaded from capture_next, against the
# unchanged unit, both in the THP and the DFE build. The claim tasks compare
# the two units under the capture_busy that the busy tasks prove of the
# unchanged unit and sec_diag. Paths are taken from the top of the tree, where
# make mutants runs the proof.
[tasks]
thp_claim thp claim
thp_busy thp busy
dfe_claim dfe claim
dfe_busy dfe busy

[options]
mode prove

[engines]
abc pdr

[script]
busy: read_verilog -I . sec_diag.v sec_diag_source.v sec_ram_1r1w.v
busy: chparam -set ECHO_TAPS 16 sec_diag
busy: hierarchy -top sec_diag
busy: rename -top sec_diag
busy: proc
busy: expose -cut sec_diag/w:last_sent
busy: expose sec_diag/w:send_start_reg sec_diag/w:packet_words
read_verilog -I . sec_csr_ctl_gold.v
thp: chparam -set THP 1 -set ECHO_TAPS 16 sec_csr_ctl
dfe: chparam -set THP 0 -set ECHO_TAPS 16 sec_csr_ctl
rename sec_csr_ctl sec_csr_ctl_gold
claim: read_verilog -I . sec_csr_ctl.v
thp_claim: chparam -set THP 1 -set ECHO_TAPS 16 sec_csr_ctl
dfe_claim: chparam -set THP 0 -set ECHO_TAPS 16 sec_csr_ctl
read_verilog -sv -formal -I . m071_capture_claim.sv
claim: prep -top sec_capture_miter
busy: prep -top sec_capture_busy
# The swap sequencer and the armed precoder swap reach the CAPTURE path only
# through refusals and the START claim, so they are cut to free values, which
# include whatever they really do.
busy: cutpoint sec_csr_ctl_gold/w:state_reg sec_csr_ctl_gold/w:timer_reg sec_csr_ctl_gold/w:pending_reg sec_csr_ctl_gold/w:armed_reg

[files]
sec_csr_ctl_gold.v gold/rtl/sec_csr_ctl.v
rtl/sec_defs.vh
rtl/sec_csr_ctl.v
rtl/sec_diag.v
rtl/sec_diag_source.v
rtl/sec_ram_1r1w.v
dv/mutants/proofs/m071_capture_claim.sv

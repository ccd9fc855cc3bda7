[tasks]
prove
cover

[options]
prove: mode prove
prove: timeout 2400
cover: mode cover
cover: depth 40

[engines]
cover: smtbmc boolector
prove: abc pdr

[script]
read_verilog -sv -formal -I . sec_diag_source.v sec_diag_source_formal.sv
prep -top sec_diag_source_formal

[files]
../../rtl/sec_defs.vh
../../rtl/sec_diag_source.v
sec_diag_source_formal.sv

[tasks]
prove
prove_product
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 40

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
~prove_product: read_slang -I . --top sec_cancel_chain_formal sec_cancel_chain.v sec_cancel_tap.v sec_cancel_chain_formal.sv
prove_product: read_slang -I . -G PRODUCT_REG=1 --top sec_cancel_chain_formal sec_cancel_chain.v sec_cancel_tap.v sec_cancel_chain_formal.sv
prep -top sec_cancel_chain_formal

[files]
../../rtl/sec_defs.vh
../../rtl/sec_cancel_chain.v
../../rtl/sec_cancel_tap.v
sec_cancel_chain_formal.sv

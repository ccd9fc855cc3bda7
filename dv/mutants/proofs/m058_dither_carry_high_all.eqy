# sec_dither_carry with bit 0 of the shared all-ones carry term set
[gold]
read_verilog -I gold/rtl gold/rtl/sec_dither_carry.v
chparam -set ENTRIES 2 sec_dither_carry
prep -top sec_dither_carry

[gate]
read_verilog -I rtl rtl/sec_dither_carry.v
chparam -set ENTRIES 2 sec_dither_carry
prep -top sec_dither_carry

# Bit 0 is read only when the fine shift is 0, where the dithered carry
# takes neither beyond_all nor carry_high. They and beyond are left unmatched
# so the solver sees them together with fine_shift.
[match sec_dither_carry]
gold-nomatch high_all
gate-nomatch high_all
gold-nomatch beyond
gate-nomatch beyond
gold-nomatch beyond_all
gate-nomatch beyond_all
gold-nomatch g_entry*carry_high
gate-nomatch g_entry*carry_high

[strategy sat]
use sat
depth 4

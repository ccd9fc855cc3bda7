// The THP build's rebuild of the partner's precoded sequence for FEXT, a
// unit of its own until sec_top routes FEXT through it
+incdir+rtl
rtl/sec_thp_csa.v
rtl/sec_fext_rebuild.v
rtl/checkers/sec_fext_rebuild_chk.sv

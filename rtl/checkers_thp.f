+incdir+rtl
rtl/checkers/sec_thp_chk.sv
rtl/checkers/sec_fext_rebuild_chk.sv

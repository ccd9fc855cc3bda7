+incdir+rtl
rtl/checkers/sec_thp_chk.sv

+incdir+rtl
rtl/checkers/sec_top_chk.sv
rtl/checkers/sec_csr_chk.sv
rtl/checkers/sec_ingress_chk.sv
rtl/checkers/sec_txhist_chk.sv
rtl/checkers/sec_cancel_chain_chk.sv
rtl/checkers/sec_ffe_chk.sv
rtl/checkers/sec_ffe_pair_chk.sv
rtl/checkers/sec_fext_chk.sv
rtl/checkers/sec_slicer_chk.sv
rtl/checkers/sec_slicer_bank_chk.sv
rtl/checkers/sec_adapt_chk.sv
rtl/checkers/sec_adapt_group_chk.sv
rtl/checkers/sec_adapt_step_chk.sv
rtl/checkers/sec_train_chk.sv
rtl/checkers/sec_train_monitor_chk.sv
rtl/checkers/sec_timing_chk.sv
rtl/checkers/sec_diag_chk.sv

+incdir+rtl
rtl/sec_top.v
rtl/sec_csr.v
rtl/sec_csr_cmd.v
rtl/sec_csr_ctl.v
rtl/sec_csr_fifo.v
rtl/sec_csr_hold.v
rtl/sec_csr_map.v
rtl/sec_csr_mm.v
rtl/sec_csr_regs.v
rtl/sec_csr_reply.v
rtl/sec_csr_stage.v
rtl/sec_ingress.v
rtl/sec_txhist.v
rtl/sec_replica.v
rtl/sec_cancel_chain.v
rtl/sec_cancel_tap.v
rtl/sec_ffe.v
rtl/sec_ffe_pair.v
rtl/sec_fext.v
rtl/sec_fext_victim.v
rtl/sec_slicer.v
rtl/sec_slicer_bank.v
rtl/sec_slicer_lane.v
rtl/sec_slicer_term.v
rtl/sec_adapt.v
rtl/sec_adapt_ctl.v
rtl/sec_adapt_error.v
rtl/sec_adapt_group.v
rtl/sec_adapt_step.v
rtl/sec_dither.v
rtl/sec_dither_carry.v
rtl/sec_train.v
rtl/sec_train_monitor.v
rtl/sec_timing.v
rtl/sec_diag.v
rtl/sec_diag_source.v
rtl/sec_ram_1r1w.v

-f rtl/sec_dfe.f
rtl/sec_thp.v
rtl/sec_thp_csa.v
rtl/sec_slicer_modulo.v
rtl/sec_train_fb.v
rtl/sec_fext_rebuild.v

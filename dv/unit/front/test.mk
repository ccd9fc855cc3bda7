# Unit tests of sec_ingress and sec_txhist

TESTS += front_ingress front_txhist front_txhist_full front_txhist_layout

FRONT_DIR   := dv/unit/front
FRONT_OUT   := $(BUILD)/front
FRONT_FLAGS := --binary --timing --assert --timescale 1ns/1ps -Irtl -j 4
FRONT_RUN   := +verilator+rand+reset+2

$(FRONT_OUT)/ingress/Vtb: rtl/sec_defs.vh rtl/sec_ingress.v rtl/checkers/sec_ingress_chk.sv \
                          $(FRONT_DIR)/tb_sec_ingress.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(FRONT_FLAGS) --top-module tb_sec_ingress --Mdir $(@D) -o Vtb \
	    $(filter-out %.vh,$^)

$(FRONT_OUT)/txhist_small/Vtb: rtl/sec_defs.vh rtl/sec_txhist.v rtl/checkers/sec_txhist_chk.sv \
                               $(FRONT_DIR)/tb_sec_txhist.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(FRONT_FLAGS) --top-module tb_sec_txhist -GECHO_TAPS=64 -GNEXT_TAPS=32 \
	    --Mdir $(@D) -o Vtb $(filter-out %.vh,$^)

# The history at the sizes of its THP layout run, in the plain build
$(FRONT_OUT)/txhist_layout/Vtb: rtl/sec_defs.vh rtl/sec_txhist.v rtl/checkers/sec_txhist_chk.sv \
                                $(FRONT_DIR)/tb_sec_txhist.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(FRONT_FLAGS) --top-module tb_sec_txhist -GECHO_TAPS=16 -GNEXT_TAPS=8 \
	    -GALIGN_BITS=1 -GLAG_BITS=4 --Mdir $(@D) -o Vtb $(filter-out %.vh,$^)

$(FRONT_OUT)/txhist_full/Vtb: rtl/sec_defs.vh rtl/sec_txhist.v rtl/checkers/sec_txhist_chk.sv \
                              $(FRONT_DIR)/tb_sec_txhist.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(FRONT_FLAGS) --top-module tb_sec_txhist --Mdir $(@D) -o Vtb \
	    $(filter-out %.vh,$^)

.PHONY: test-front_ingress test-front_txhist test-front_txhist_full test-front_txhist_layout

test-front_ingress: $(FRONT_OUT)/ingress/Vtb
	$< +seed=1 +verilator+seed+1 $(FRONT_RUN)
	$< +seed=7 +verilator+seed+7 $(FRONT_RUN)

test-front_txhist: $(FRONT_OUT)/txhist_small/Vtb
	$< +seed=3 +verilator+seed+3 $(FRONT_RUN)
	$< +seed=5 +verilator+seed+5 $(FRONT_RUN)

test-front_txhist_layout: $(FRONT_OUT)/txhist_layout/Vtb
	$< +seed=4 +verilator+seed+4 $(FRONT_RUN)

test-front_txhist_full: $(FRONT_OUT)/txhist_full/Vtb
	$< +seed=2 +verilator+seed+2 $(FRONT_RUN)

# Canceller chain tests, run through sec_replica in its echo and NEXT shapes
CHAIN_BUILD := $(BUILD)/cancel
CHAIN_SRC   := rtl/sec_cancel_tap.v rtl/sec_cancel_chain.v rtl/sec_replica.v \
               rtl/checkers/sec_cancel_chain_chk.sv dv/unit/chain/tb_cancel_chain.sv

# Each test builds its own model, and most runs take under a second, so the
# models are compiled without C++ optimization.
CHAIN_QUICK := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
CHAIN_FLAGS := --binary --timing --timescale 1ns/1ps --assert -j $(JOBS) \
               --x-assign unique --x-initial unique -Irtl --top-module tb_cancel_chain -o tb \
               $(CHAIN_QUICK)

# $(1) test name, $(2) parameters, $(3) seed
define chain_test
TESTS += $(1)
.PHONY: test-$(1)
test-$(1):
	@mkdir -p $(CHAIN_BUILD)/$(1)
	$(VERILATOR) $(CHAIN_FLAGS) --Mdir $(CHAIN_BUILD)/$(1) $(2) $(CHAIN_SRC)
	set -o pipefail; $(CHAIN_BUILD)/$(1)/tb +seed=$(3) +verilator+rand+reset+2 \
	    +verilator+seed+$(3) | tee $(CHAIN_BUILD)/$(1)/run.log
	grep -qx PASS $(CHAIN_BUILD)/$(1)/run.log
endef

$(eval $(call chain_test,chain_echo_small,-GUNIT=0 -GTAPS=24 -GSWAP_SPAN=32,11))
$(eval $(call chain_test,chain_echo_product_reg,-GUNIT=0 -GTAPS=24 -GSWAP_SPAN=32 -GPRODUCT_REG=1,12))
$(eval $(call chain_test,chain_echo_thp,-GUNIT=0 -GTAPS=24 -GSYM_W=10 -GSUM_W=37 -GSWAP_SPAN=32,13))
$(eval $(call chain_test,chain_next_small,-GUNIT=1 -GTAPS=16 -GSUM_W=29 -GSWAP_SPAN=32,14))
$(eval $(call chain_test,chain_next_long_span,-GUNIT=1 -GTAPS=16 -GSUM_W=29 -GSWAP_SPAN=328,16))
$(eval $(call chain_test,chain_echo_full,-GUNIT=0 -GTAPS=320 -GSWAP_SPAN=328,15))

# Register header against the shared definitions and the specification
TESTS += regs_header

REGS_OUT := $(BUILD)/infra
REGS_USE := SEC_ECHO_WORD(3, 319), SEC_NEXT_WORD(3, 2, 127), SEC_FEXT_WORD(3, 2, 17), \
            SEC_FFE_WORD(3, 31), SEC_DFE_WORD(3, 24), SEC_THP_WORD(3, 24), SEC_REG_TRIM(3), \
            SEC_REG_DELAY(3), SEC_REG_CLIP_COUNT(3), SEC_REG_SNR(3), SEC_REG_MSE(3), \
            SEC_REG_STEP(4, 2, 1), SEC_STEP_GEAR_MASK(7)

.PHONY: test-regs_header
test-regs_header:
	@mkdir -p $(REGS_OUT)
	$(PYTHON) sw/check_regs.py sw/sec_regs.h rtl/sec_defs.vh doc/interface.rst
	printf '#include "sec_regs.h"\nconst unsigned sec_words[] = {%s};\n' '$(REGS_USE)' | \
	  cc -std=c99 -Wall -Wextra -Werror -pedantic -Isw -x c -c -o $(REGS_OUT)/sec_regs.o -

"""Canceller step rule values the float twins run at: the reset values of the registers."""

from .params import sec
from .regs import FFE_INIT_RESET, GAIN_GEARS_RESET


def _signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


# OFFSET of echo and NEXT in quarter bits
RULE_OFFSET = (_signed(sec("STEP_OFFSET_RESET") & 0x3FF, 10), _signed(sec("STEP_OFFSET_RESET") >> 16 & 0x3FF, 10))
# W saturation in 1 / LSB^2, summed over every update decision of a pair (W_CAP counts units of 2^-4)
RULE_W_CAP = sec("W_CAP_RESET") / 16.0
# EQUALIZE gears in which only the FFE main tap adapts
RULE_GAIN_GEARS = GAIN_GEARS_RESET
# FFE main tap after INIT in level per LSB
RULE_FFE_INIT = FFE_INIT_RESET / float(1 << sec("FFE_COEF_FRAC"))

# start-up registers written over their reset values for the rule's runs: none, the twins run from reset
RULE_REGISTERS = {}

"""Canceller step rule values the twins run at, proposed as register reset values."""

from .regs import STEP_TABLE_RESET

# OFFSET of echo and NEXT in quarter bits
RULE_OFFSET = (14, 14)
# W saturation in 1 / LSB^2, summed over every update decision of a pair
RULE_W_CAP = float(3 << 16)
# EQUALIZE gears in which only the FFE main tap adapts
RULE_GAIN_GEARS = 0
# FFE main tap after INIT in level per LSB (FFE_INIT.VALUE 0x2000)
RULE_FFE_INIT = 0.25


def rule_steps():
    """Step table with the echo and NEXT entries of CANCEL and TRACK flat at the coarsest step the rule may
    take, so the table only caps the rule."""
    steps = {name: [list(row) for row in rows] for name, rows in STEP_TABLE_RESET.items()}
    for name in ("echo", "next"):
        steps[name][0] = [10] * 8
        steps[name][2] = [17] * 8
    return {name: tuple(tuple(row) for row in rows) for name, rows in steps.items()}


# start-up registers written over their reset values for the rule's runs: a longer CANCEL turn, because
# from a cold start CANCEL is limited by the rate and not by the noise
RULE_REGISTERS = {"steps": rule_steps(), "cancel_len": 0x18000}

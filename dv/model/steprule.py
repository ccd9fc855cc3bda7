"""Canceller step rule values the twins run at, proposed as register reset values."""

# OFFSET of echo and NEXT in quarter bits
RULE_OFFSET = (12, 12)
# W saturation in 1 / LSB^2, summed over every update decision of a pair
RULE_W_CAP = float("inf")
# EQUALIZE gears in which only the FFE main tap adapts
RULE_GAIN_GEARS = 0
# start-up registers written over their reset values for the rule's runs
RULE_REGISTERS = {}

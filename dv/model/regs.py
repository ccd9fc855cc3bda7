"""Register map, coefficient windows and management responses."""

from dataclasses import dataclass

from .coef import Bank, decode
from .params import PAIRS, Build, sec
from .sequencer import GEAR_LEN_ADDRESSES, mse_code, snr_code, step_address

OKAY = sec("RESP_OKAY")
SLVERR = sec("RESP_SLVERR")
WINDOW_SIZE = 1 << sec("WIN_OFS_W")
LIVE_BASE = sec("LIVE_BASE")
SHADOW_BASE = sec("SHADOW_BASE")
REG_FFE_INIT = sec("REG_FFE_INIT")
REG_FILT_CFG = sec("REG_FILT_CFG")

# reset values the model takes
CANCEL_LEN_RESET = 0x18000
EQUALIZE_LEN_RESET = 0x0C000
GEAR_LEN_RESET = (0x00800, 0x00400, 0x02000)
GAIN_GEARS_LSB = sec("GAIN_GEARS_LSB")
GAIN_GEARS_RESET = sec("GEAR_LEN_1_RESET") >> GAIN_GEARS_LSB & 7
CANCEL_CHECK_RESET = 0x07
MSE_EQ_THRESH_RESET = 0x00C000
# DFE build, THP build
MSE_DIV_THRESH_RESET = (0x002600, 0x002600)
LOCK_LIMIT_RESET = 0x08000
LOCK_MSE_RESET = (0x002600, 0x002600)
ACQ_LIMIT_RESET = 0x00000
MSE_LEAK_RESET = 0xA
FFE_HOLD_RESET = 0
FFE_HOLD_RATIO_RESET = 0xF0
FFE_INIT_RESET = 0x02000
FILT_SHIFT_RESET = 7

# step table after reset: shifts of gears 0 to 7 in CANCEL, EQUALIZE and TRACK
STEP_CLASSES = ("echo", "next", "fext", "ffe", "dfe")
STEP_PHASES = ("CANCEL", "EQUALIZE", "TRACK")
GEARS = 8
STEP_TABLE_RESET = {
    "echo": ((10, 10, 11, 12, 14, 15, 15, 15), (31, 31, 31, 31, 16, 17, 17, 17), (17, 17, 18, 19, 19, 20, 20, 20)),
    "next": ((10, 10, 11, 12, 14, 15, 15, 15), (31, 31, 31, 31, 16, 17, 17, 17), (17, 17, 18, 19, 19, 20, 20, 20)),
    "fext": ((31, 31, 31, 31, 31, 31, 31, 31), (31, 31, 31, 31, 17, 18, 19, 19), (20, 20, 20, 21, 21, 22, 22, 22)),
    "ffe": ((31, 31, 31, 31, 31, 31, 31, 31), (20, 20, 20, 20, 19, 21, 23, 23), (23, 23, 24, 24, 24, 25, 25, 25)),
    "dfe": ((31, 31, 31, 31, 31, 31, 31, 31), (13, 13, 13, 13, 14, 16, 17, 17), (17, 18, 18, 18, 19, 19, 19, 19)),
}


def step_words(table=None):
    """{address: word} of the STEP_c_h_w registers for a step table."""
    table = table or STEP_TABLE_RESET
    words = {}
    for c, name in enumerate(STEP_CLASSES):
        for row, gears in enumerate(table[name]):
            for word in range(2):
                words[step_address(c, row, word)] = sum(
                    shift << (8 * (gear - 4 * word)) for gear, shift in enumerate(gears) if gear >> 2 == word)
    return words


def step_reset_words():
    return step_words()


@dataclass(frozen=True)
class Field:
    register: str
    address: int
    name: str
    msb: int
    lsb: int
    access: str
    reset: int

    @property
    def mask(self):
        return ((1 << (self.msb - self.lsb + 1)) - 1) << self.lsb


def _fields(build):
    rows = [
        ("ID", sec("REG_ID"), "ID", 31, 0, "RO", sec("ID_VALUE")),
        ("BUILD", sec("REG_BUILD"), "THP", 0, 0, "RO", build.thp),
        ("BUILD", sec("REG_BUILD"), "ECHO_TAPS", 31, 16, "RO", build.echo_taps),
        ("TAPS", sec("REG_TAPS"), "NEXT_TAPS", 15, 0, "RO", build.next_taps),
        ("TAPS", sec("REG_TAPS"), "FFE_TAPS", 23, 16, "RO", build.ffe_taps),
        ("TAPS", sec("REG_TAPS"), "FB_TAPS", 31, 24, "RO", build.fb_taps),
        ("TAPS2", sec("REG_TAPS2"), "FEXT_TAPS", 7, 0, "RO", build.fext_taps),
        ("TAPS2", sec("REG_TAPS2"), "FFE_PRE", 15, 8, "RO", build.ffe_pre),
    ]
    ctrl_reset = sec("CTRL_RESET")
    for name in ("RATE", "MASTER", "AUTO_START", "AUTO_RETRAIN", "FREEZE", "QUIET", "FILTERED"):
        bit = sec("CTRL_" + name)
        rows.append(("CTRL", sec("REG_CTRL"), "FILTERED_ERROR" if name == "FILTERED" else name,
                     bit, bit, "RW", ctrl_reset >> bit & 1))
    cmd = sec("REG_CMD")
    rows += [
        ("CMD", cmd, "START", sec("CMD_START"), sec("CMD_START"), "CMD", 0),
        ("CMD", cmd, "HALT", sec("CMD_HALT"), sec("CMD_HALT"), "CMD", 0),
        ("CMD", cmd, "SWAP", sec("CMD_SWAP"), sec("CMD_SWAP"), "CMD", 0),
        ("CMD", cmd, "SWAP_CLASS", sec("CMD_CLASS_LSB") + 1, sec("CMD_CLASS_LSB"), "CMD", 0),
        ("CMD", cmd, "CAPTURE", sec("CMD_CAPTURE"), sec("CMD_CAPTURE"), "CMD", 0),
        ("CMD", cmd, "ARM", sec("CMD_ARM"), sec("CMD_ARM"), "CMD", 0),
    ]
    status = sec("REG_STATUS")
    for name in ("SWAP_PENDING", "INIT_BUSY", "CAPTURE_BUSY", "LOCK", "FROZEN", "SET_READY",
                 "PRECODER_ARMED"):
        bit = sec("STAT_" + name)
        rows.append(("STATUS", status, name, bit, bit, "RO", 0))
    rows.append(("STATUS", status, "TRAIN_STATE", sec("STAT_STATE_LSB") + sec("STATE_W") - 1,
                 sec("STAT_STATE_LSB"), "RO", 0))
    irq = sec("REG_IRQ_STATUS")
    for name in ("SWAP_DONE", "CADENCE", "OVF_INGRESS", "OVF_CANCEL", "OVF_FEXT", "OVF_FFE",
                 "OVF_SLICER", "OVF_THP", "TRAIN_FAIL", "DIVERGE", "TRAIN_DONE", "LOCK_LOST",
                 "CAPTURE_DONE", "OVF_TIMING", "SET_READY"):
        bit = sec("IRQ_" + name)
        rows.append(("IRQ_STATUS", irq, "CADENCE_ERR" if name == "CADENCE" else name, bit, bit, "W1C", 0))
    rows.append(("IRQ_STATUS", irq, "CLIP", sec("IRQ_CLIP_LSB") + PAIRS - 1, sec("IRQ_CLIP_LSB"), "W1C", 0))
    rows.append(("IRQ_ENABLE", sec("REG_IRQ_ENABLE"), "ENABLE", sec("IRQ_W") - 1, 0, "RW", 0))
    unity = 1 << sec("GAIN_FRAC")
    for p in range(PAIRS):
        rows += [
            (f"TRIM_{p}", sec("REG_TRIM0") + p, "OFFSET", sec("OFFSET_W") - 1, 0, "RW", 0),
            (f"TRIM_{p}", sec("REG_TRIM0") + p, "GAIN", 16 + sec("GAIN_W") - 1, 16, "RW", unity),
            (f"DELAY_{p}", sec("REG_DELAY0") + p, "BULK", sec("BULK_W") - 1, 0, "RW", 0),
            (f"DELAY_{p}", sec("REG_DELAY0") + p, "ALIGN", 8 + sec("ALIGN_W") - 1, 8, "RW", 0),
            (f"CLIP_COUNT_{p}", sec("REG_CLIP_COUNT0") + p, "COUNT", 15, 0, "WC", 0),
            (f"SNR_{p}", sec("REG_SNR0") + p, "SNR", 15, 0, "RO", 0),
            (f"MSE_{p}", sec("REG_MSE0") + p, "MSE", 23, 0, "RO", 0),
        ]
    rows += [
        ("CLIP_CFG", sec("REG_CLIP_CFG"), "LEVEL", sec("SAMPLE_W") - 2, 0, "RW", (1 << (sec("SAMPLE_W") - 1)) - 1),
        ("CLIP_CFG", sec("REG_CLIP_CFG"), "HOLDOFF", 31, 16, "RW", 0x100),
        ("CANCEL_LEN", sec("REG_CANCEL_LEN"), "LEN", 19, 0, "RW", CANCEL_LEN_RESET),
        ("EQUALIZE_LEN", sec("REG_EQUALIZE_LEN"), "LEN", 19, 0, "RW", EQUALIZE_LEN_RESET),
        ("GEAR_LEN_0", GEAR_LEN_ADDRESSES[0], "LEN", 19, 0, "RW", GEAR_LEN_RESET[0]),
        ("CANCEL_CHECK", sec("REG_CANCEL_CHECK"), "SHIFT", 4, 0, "RW", CANCEL_CHECK_RESET),
        ("MSE_EQ_THRESH", sec("REG_MSE_EQ"), "THRESH", 23, 0, "RW", MSE_EQ_THRESH_RESET),
        ("MSE_DIV_THRESH", sec("REG_MSE_DIV"), "THRESH", 23, 0, "RW", MSE_DIV_THRESH_RESET[1 if build.thp else 0]),
        ("DIV_COUNT", sec("REG_DIV_COUNT"), "COUNT", 19, 0, "RW", 0x01000),
        ("MSE_CFG", sec("REG_MSE_CFG"), "LEAK", 3, 0, "RW", MSE_LEAK_RESET),
        ("FFE_HOLD", sec("REG_FFE_HOLD"), "VALUE", sec("COEF_W") - 1, 0, "RW", FFE_HOLD_RESET),
        ("FFE_HOLD", sec("REG_FFE_HOLD"), "RATIO", 25, 18, "RW", FFE_HOLD_RATIO_RESET),
        ("FFE_HOLD", sec("REG_FFE_HOLD"), "DRIFT", 29, 29, "RW", 0),
        ("FFE_HOLD", sec("REG_FFE_HOLD"), "SOURCE", 30, 30, "RW", 1),
        ("FFE_HOLD", sec("REG_FFE_HOLD"), "ENABLE", 31, 31, "RW", 1),
        ("FFE_INIT", REG_FFE_INIT, "VALUE", sec("COEF_W") - 1, 0, "RW", FFE_INIT_RESET),
        ("FILT_CFG", REG_FILT_CFG, "SHIFT", 3, 0, "RW", FILT_SHIFT_RESET),
        ("GEAR_LEN_1", GEAR_LEN_ADDRESSES[1], "LEN", 19, 0, "RW", GEAR_LEN_RESET[1]),
        ("GEAR_LEN_1", GEAR_LEN_ADDRESSES[1], "GAIN_GEARS", GAIN_GEARS_LSB + 2, GAIN_GEARS_LSB, "RW",
         GAIN_GEARS_RESET),
        ("GEAR_LEN_2", GEAR_LEN_ADDRESSES[2], "LEN", 19, 0, "RW", GEAR_LEN_RESET[2]),
        ("TIMING_CFG", sec("REG_TIMING_CFG"), "PAIRS", 3, 0, "RW", 0xF),
        ("TIMING_CFG", sec("REG_TIMING_CFG"), "KP_SHIFT", 12, 8, "RW", 0x08),
        ("TIMING_CFG", sec("REG_TIMING_CFG"), "KI_SHIFT", 20, 16, "RW", 0x10),
        ("PHASE_CFG", sec("REG_PHASE_CFG"), "MASTER_CODE", sec("PHASE_W") - 1, 0, "RW", 0),
        ("LOCK_CFG", sec("REG_LOCK_CFG"), "WINDOW", 15, 0, "RW", 0x0100),
        ("PHASE", sec("REG_PHASE"), "CODE", sec("PHASE_W") - 1, 0, "RO", 0),
        ("LOCK_LIMIT", sec("REG_LOCK_LIMIT"), "LEN", 19, 0, "RW", LOCK_LIMIT_RESET),
        ("LOCK_MSE", sec("REG_LOCK_MSE"), "THRESH", 23, 0, "RW", LOCK_MSE_RESET[1 if build.thp else 0]),
        ("ACQ_TRY", sec("REG_ACQ_TRY"), "LIMIT", sec("ACQ_LIMIT_W") - 1, 0, "RW", ACQ_LIMIT_RESET),
        ("ACQ_TRY", sec("REG_ACQ_TRY"), "RETRIES", sec("ACQ_RETRIES_LSB") + sec("ACQ_RETRIES_W") - 1,
         sec("ACQ_RETRIES_LSB"), "RO", 0),
        ("CAPTURE_CFG", sec("REG_CAPTURE_CFG"), "FIRST", 8, 0, "RW", 0),
        ("CAPTURE_CFG", sec("REG_CAPTURE_CFG"), "COUNT", 24, 16, "RW", build.echo_taps),
        ("CAPTURE_CFG", sec("REG_CAPTURE_CFG"), "PAIR", 29, 28, "RW", 0),
        ("EXCHANGE_LEN", sec("REG_EXCHANGE_LEN"), "LEN", 19, 0, "RW", 0x02000),
        ("LINK", sec("REG_LINK"), "PARTNER_ARMED", 0, 0, "RW", 0),
        ("STEP_RULE", sec("REG_STEP_RULE"), "ENABLE", 0, 0, "RW", sec("STEP_RULE_RESET") & 1),
        ("STEP_OFFSET", sec("REG_STEP_OFFSET"), "ECHO", 9, 0, "RW", sec("STEP_OFFSET_RESET") & 0x3FF),
        ("STEP_OFFSET", sec("REG_STEP_OFFSET"), "NEXT", 25, 16, "RW", sec("STEP_OFFSET_RESET") >> 16 & 0x3FF),
        ("W_CAP", sec("REG_W_CAP"), "CAP", 31, 0, "RW", sec("W_CAP_RESET")),
    ]
    resets = step_words()
    for c, class_name in enumerate(STEP_CLASSES):
        for h, phase_name in enumerate(STEP_PHASES):
            for gear in range(GEARS):
                address = step_address(c, h, gear >> 2)
                lsb = 8 * (gear & 3)
                rows.append((f"STEP_{class_name.upper()}_{phase_name}", address, f"GEAR{gear}",
                             lsb + 4, lsb, "RW", resets[address] >> lsb & 0x1F))
    return [Field(*row) for row in rows]


def byte_mask(byteenable):
    mask = 0
    for lane in range(4):
        if byteenable >> lane & 1:
            mask |= 0xFF << (8 * lane)
    return mask


class RegisterFile:
    """Registers and windows as the management port sees them.

    Status inputs (pending swap, events) are driven by the owner; write()
    returns the response and the command it started, if any.
    """

    def __init__(self, build=None):
        self.build = build or Build()
        self.fields = _fields(self.build)
        self.by_address = {}
        for item in self.fields:
            self.by_address.setdefault(item.address, []).append(item)
        self.live = Bank(self.build)
        self.shadow = Bank(self.build, shadow=True)
        self.reset()

    def reset(self):
        """Control state back to reset values; coefficient banks are kept."""
        self.words = {}
        for address, items in self.by_address.items():
            self.words[address] = sum(f.reset << f.lsb for f in items if f.access != "CMD")
        self.swap_pending = False
        self.init_busy = False
        self.capture_busy = False
        # a START or CAPTURE answered OKAY that has not acted yet counts as running
        self.start_in_flight = False
        self.init_due = False
        self.capture_in_flight = False
        self.frozen = False
        # THP build: an armed precoder swap, and the set frozen and readable
        self.precoder_armed = False
        self.set_ready = False
        self.exchange = False
        self.train_state = 0
        self.mse = [0] * PAIRS
        # MSE_p two cycles back, which SNR_p shows; None in the first cycle after reset
        self.snr_mse = None
        self.phase_code = 0
        self.lock = False
        self.retries = 0

    def get(self, register, name):
        for item in self.fields:
            if item.register == register and item.name == name:
                return (self.words[item.address] & item.mask) >> item.lsb
        raise KeyError((register, name))

    def raise_irq(self, bits):
        self.words[sec("REG_IRQ_STATUS")] |= bits

    @property
    def irq(self):
        return bool(self.words[sec("REG_IRQ_STATUS")] & self.words[sec("REG_IRQ_ENABLE")])

    def read(self, address):
        if LIVE_BASE <= address < LIVE_BASE + WINDOW_SIZE:
            value = self.live.read(address - LIVE_BASE)
        elif SHADOW_BASE <= address < SHADOW_BASE + WINDOW_SIZE:
            value = self.shadow.read(address - SHADOW_BASE)
        elif address in self.by_address:
            word = self.words[address]
            if address == sec("REG_STATUS"):
                word |= self.swap_pending << sec("STAT_SWAP_PENDING")
                word |= self.init_busy << sec("STAT_INIT_BUSY")
                word |= self.capture_busy << sec("STAT_CAPTURE_BUSY")
                word |= self.frozen << sec("STAT_FROZEN")
                word |= self.lock << sec("STAT_LOCK")
                word |= self.set_ready << sec("STAT_SET_READY")
                word |= self.precoder_armed << sec("STAT_PRECODER_ARMED")
                word |= self.train_state << sec("STAT_STATE_LSB")
            elif address == sec("REG_PHASE"):
                word = self.phase_code
            elif address == sec("REG_ACQ_TRY"):
                word |= self.retries << sec("ACQ_RETRIES_LSB")
            elif sec("REG_MSE0") <= address < sec("REG_MSE0") + PAIRS:
                word = mse_code(self.mse[address - sec("REG_MSE0")])
            elif sec("REG_SNR0") <= address < sec("REG_SNR0") + PAIRS:
                source = self.snr_mse
                word = 0 if source is None else snr_code(mse_code(source[address - sec("REG_SNR0")]))
            return word & 0xFFFFFFFF, OKAY
        else:
            return 0, SLVERR
        if value is None:
            return 0, SLVERR
        return value & 0xFFFFFFFF, OKAY

    def write(self, address, data, byteenable):
        """Apply one write beat. Returns (response, command or None)."""
        mask = byte_mask(byteenable)
        if LIVE_BASE <= address < LIVE_BASE + WINDOW_SIZE:
            return SLVERR, None
        if SHADOW_BASE <= address < SHADOW_BASE + WINDOW_SIZE:
            offset = address - SHADOW_BASE
            if self.swap_pending or self.shadow.read(offset) is None:
                return SLVERR, None
            if self.precoder_armed and decode(self.build, offset, shadow=True)[0] == "thp":
                return SLVERR, None
            self.shadow.write(offset, data, byteenable)
            return OKAY, None
        items = self.by_address.get(address)
        if not items or all(f.access == "RO" for f in items):
            return SLVERR, None
        if address == sec("REG_CMD"):
            return self._command(data, mask)
        word = self.words[address]
        for item in items:
            lanes = mask & item.mask
            if item.access == "RW":
                word = (word & ~lanes) | (data & lanes)
            elif item.access == "W1C":
                word &= ~(data & lanes)
            elif item.access == "WC" and mask:
                word &= ~item.mask
        self.words[address] = word
        return OKAY, None

    def _command(self, data, mask):
        bits = {name: data >> sec("CMD_" + name) & 1 for name in ("START", "HALT", "SWAP", "CAPTURE", "ARM")}
        swap_class = data >> sec("CMD_CLASS_LSB") & 3
        if sum(bits.values()) > 1:
            return SLVERR, None
        init_busy = self.init_busy or self.start_in_flight
        capture_busy = self.capture_busy or self.capture_in_flight
        if bits["SWAP"] and (swap_class == 0 or self.swap_pending or init_busy or self.init_due or capture_busy):
            return SLVERR, None
        if bits["CAPTURE"] and (self.swap_pending or capture_busy):
            return SLVERR, None
        if bits["SWAP"] and self.precoder_armed:
            return SLVERR, None
        if bits["ARM"] and (not self.build.thp or not self.exchange or self.swap_pending or init_busy
                            or self.init_due):
            return SLVERR, None
        acted = {name: value and bool(mask >> sec("CMD_" + name) & 1) for name, value in bits.items()}
        if acted["SWAP"] and mask >> sec("CMD_CLASS_LSB") & 3 != 3:
            acted["SWAP"] = False
        for name, value in acted.items():
            if value:
                return OKAY, (name, swap_class)
        return OKAY, None

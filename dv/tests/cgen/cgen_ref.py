"""Reference codes for the code generator bench.

The standard codes are built here straight from the published interface specifications and share
nothing with the generator convention of doc/cgen.rst. GenRef follows doc/cgen.rst for the
programmable cases (short codes, seeks, overlays, every mode).
"""

# IS-GPS-200, Section 3.3.2.3: C/A G1 = 1 + x^3 + x^10, G2 = 1 + x^2 + x^3 + x^6 + x^8 + x^9 + x^10
CA_G1_TAPS = (3, 10)
CA_G2_TAPS = (2, 3, 6, 8, 9, 10)

# IS-GPS-200, Table 3-Ia: G2 phase selector taps, PRN 1 to 32
CA_PHASE_SELECT = (
    (2, 6), (3, 7), (4, 8), (5, 9), (1, 9), (2, 10), (1, 8), (2, 9),
    (3, 10), (2, 3), (3, 4), (5, 6), (6, 7), (7, 8), (8, 9), (9, 10),
    (1, 4), (2, 5), (3, 6), (4, 7), (5, 8), (6, 9), (1, 3), (4, 6),
    (5, 7), (6, 8), (7, 9), (8, 10), (1, 6), (2, 7), (3, 8), (4, 9),
)

# IS-GPS-200, Table 3-Ia: first 10 chips of C/A, octal, PRN 1 to 32
CA_FIRST_CHIPS_OCTAL = (
    0o1440, 0o1620, 0o1710, 0o1744, 0o1133, 0o1455, 0o1131, 0o1454,
    0o1626, 0o1504, 0o1642, 0o1750, 0o1764, 0o1772, 0o1775, 0o1776,
    0o1156, 0o1467, 0o1633, 0o1715, 0o1746, 0o1763, 0o1063, 0o1706,
    0o1743, 0o1761, 0o1770, 0o1774, 0o1127, 0o1453, 0o1625, 0o1712,
)

# IS-GPS-705, Section 3.3.2.1: XA = 1 + x^9 + x^10 + x^12 + x^13 (all ones, reset after 8190
# chips), XB = 1 + x + x^3 + x^4 + x^6 + x^7 + x^8 + x^12 + x^13
L5_XA_TAPS = (9, 10, 12, 13)
L5_XB_TAPS = (1, 3, 4, 6, 7, 8, 12, 13)
L5_CODE_LENGTH = 10230
L5_XA_RESET = 8190

# IS-GPS-705, Table 3-Ia: initial XB states (leftmost digit is stage 1) and XB advances in chips
# (by PRN)
L5_XB_INIT = {
    "I5": {1: "0101011100100", 2: "1100000110101", 32: "0000010111001"},
    "Q5": {1: "1001011001100", 2: "0100011110110"},
}
L5_XB_ADVANCE = {"I5": {1: 266, 2: 365, 32: 7187}, "Q5": {1: 1701, 2: 323}}

# IS-GPS-705, Section 3.3.2.2: Neuman-Hofman overlays, first bit first
L5_NH10 = (0, 0, 0, 0, 1, 1, 0, 1, 0, 1)
L5_NH20 = (0, 0, 0, 0, 0, 1, 0, 0, 1, 1, 0, 1, 0, 1, 0, 0, 1, 1, 1, 0)

# IS-GPS-200, Section 3.3.2.4: L2C register polynomial, 27 stages, modular form
L2C_POLY = (3, 4, 5, 6, 9, 11, 13, 16, 19, 21, 24, 27)
L2C_STAGES = 27

# IS-GPS-200, Table 3-IIa: CM initial, CL initial, CM end, CL end states (octal), PRN 1 to 5
L2C_STATES = (
    (0o742417664, 0o624145772, 0o552566002, 0o267724236),
    (0o756014035, 0o506610362, 0o034445034, 0o167516066),
    (0o002747144, 0o220360016, 0o723443711, 0o771756405),
    (0o066265724, 0o710406104, 0o511222013, 0o047202624),
    (0o601403471, 0o001143345, 0o463055213, 0o052770433),
)


def tap_mask(taps):
    return sum(1 << (tap - 1) for tap in taps)


def fib_state_from_chips(chips):
    """Initial state holding the first L chips, chip 0 in stage L."""
    length = len(chips)
    return sum(chip << (length - 1 - index) for index, chip in enumerate(chips))


def _shift_list(stages, taps):
    feedback = 0
    for tap in taps:
        feedback ^= stages[tap - 1]
    return [feedback] + stages[:-1]


def ca_code(prn):
    """C/A code by G1 and the G2 phase selector (IS-GPS-200, Figure 3-1 and Table 3-Ia)."""
    g1 = [1] * 10
    g2 = [1] * 10
    first, second = CA_PHASE_SELECT[prn - 1]
    chips = []
    for _ in range(1023):
        chips.append(g1[9] ^ g2[first - 1] ^ g2[second - 1])
        g1 = _shift_list(g1, CA_G1_TAPS)
        g2 = _shift_list(g2, CA_G2_TAPS)
    first_ten = int("".join(str(chip) for chip in chips[:10]), 2)
    assert first_ten == CA_FIRST_CHIPS_OCTAL[prn - 1], f"C/A reference PRN {prn} disagrees with Table 3-Ia"
    return chips


def _l5_xb_stages(xb_string):
    return [int(digit) for digit in xb_string]


def l5_code(xb_string):
    """I5 or Q5 code: XA (short-cycled) XOR XB from its tabulated initial state."""
    xa = [1] * 13
    xb = _l5_xb_stages(xb_string)
    chips = []
    for chip_index in range(L5_CODE_LENGTH):
        chips.append(xa[12] ^ xb[12])
        xa = _shift_list(xa, L5_XA_TAPS)
        if chip_index + 1 == L5_XA_RESET:
            xa = [1] * 13
        xb = _shift_list(xb, L5_XB_TAPS)
    return chips


def l5_check_advances():
    """The tabulated XB states are the all-ones XB register advanced by the tabulated chips."""
    for component, table in L5_XB_ADVANCE.items():
        for prn, advance in table.items():
            stages = [1] * 13
            for _ in range(advance):
                stages = _shift_list(stages, L5_XB_TAPS)
            assert "".join(map(str, stages)) == L5_XB_INIT[component][prn], \
                f"XB state of {component} PRN {prn}"


def l2c_code(initial_octal, count, end_state=None):
    """CM or CL chips from the modular register of IS-GPS-200 (output at the last stage, fed back
    into every tapped stage). end_state, when given, is the tabulated state at the last chip."""
    feedback_mask = 0
    for tap in L2C_POLY:
        feedback_mask |= 1 << (tap - 1)
    state = initial_octal
    chips = []
    for chip_index in range(count):
        if end_state is not None and chip_index == count - 1:
            assert state == end_state, "L2C reference end state disagrees with Table 3-IIa"
        out = state & 1
        chips.append(out)
        state >>= 1
        if out:
            state ^= feedback_mask
    return chips


class GenRef:
    """Generator of doc/cgen.rst: Fibonacci registers, chip index, G1 short cycle, modes, overlay."""

    def __init__(self, mode, l2c_sel, g1_len, g2_len, g1_taps, g1_init, g2_taps, g2_init,
                 code_last, g1_reset, ovl_en, ovl_len, overlay):
        self.mode = mode
        self.sel = l2c_sel
        self.g1_len = g1_len
        self.g2_len = g2_len
        self.g1_taps = g1_taps & ((1 << g1_len) - 1)
        self.g2_taps = g2_taps & ((1 << g2_len) - 1)
        self.g1_init = g1_init & ((1 << 27) - 1)
        self.g2_init = g2_init & ((1 << 27) - 1)
        self.code_last = code_last
        self.g1_reset = g1_reset
        self.ovl_en = ovl_en
        self.ovl_len = ovl_len
        self.overlay = overlay
        self.load()

    @staticmethod
    def fib_step(state, taps, length):
        feedback = bin(state & taps & ((1 << length) - 1)).count("1") & 1
        return ((state << 1) | feedback) & ((1 << 27) - 1)

    @staticmethod
    def fib_run(taps, init, length, steps):
        state = init
        for _ in range(steps):
            state = GenRef.fib_step(state, taps, length)
        return state

    def load(self):
        self.g1 = self.g1_init
        self.g2 = self.g2_init
        self.index = 0
        self.slot = 0
        self.g1_count = 0
        self.period = 0

    @property
    def pair_mode(self):
        return self.mode == 2 and self.sel == 0

    def _out(self, state, length):
        return (state >> (length - 1)) & 1

    def chip(self):
        g1_out = self._out(self.g1, self.g1_len)
        g2_out = self._out(self.g2, self.g2_len)
        if self.mode == 0:
            return g1_out ^ g2_out
        if self.mode == 2:
            if self.sel == 0:
                return g2_out if self.slot else g1_out
            return g2_out if self.sel == 2 else g1_out
        return g1_out

    def ovl(self):
        if not self.ovl_en or self.ovl_len == 0:
            return 0
        return (self.overlay >> self.period) & 1

    def step(self, full=None):
        if full is None:
            full = not self.pair_mode
        shift_g1 = full or self.slot == 0
        shift_g2 = full or self.slot == 1
        next_index = full or self.slot == 1
        if next_index and self.index == self.code_last:
            self.g1 = self.g1_init
            self.g2 = self.g2_init
            self.index = 0
            self.slot = 0
            self.g1_count = 0
            self.period = 0 if self.period + 1 >= self.ovl_len else self.period + 1
            return
        if shift_g1:
            if self.g1_reset and self.g1_count + 1 == self.g1_reset:
                self.g1 = self.g1_init
                self.g1_count = 0
            else:
                self.g1 = self.fib_step(self.g1, self.g1_taps, self.g1_len)
                self.g1_count += 1
        if shift_g2:
            self.g2 = self.fib_step(self.g2, self.g2_taps, self.g2_len)
        if next_index:
            self.index += 1
        self.slot = 0 if full else 1 - self.slot

    def seek(self, target):
        self.load()
        if target > self.code_last:
            target = 0
        while self.index != target:
            self.step(full=True)

    def run_from(self, target, count):
        self.seek(target)
        chips = []
        ovls = []
        for _ in range(count):
            chips.append(self.chip())
            ovls.append(self.ovl())
            self.step()
        return chips, ovls

    def sequence(self, target, count):
        return self.run_from(target, count)[0]


l5_check_advances()


class MemRef:
    """Memory code of doc/boc.rst: chip i is bit (i mod 32) of word base + i / 32, and the overlay bit of
    period p is bit (p mod 32) of word ovl_base + p / 32. Works on a dict of word address to value."""

    def __init__(self, words, base, code_last, ovl_base=0, ovl_length=0):
        self.words = words
        self.base = base
        self.length = code_last + 1
        self.ovl_base = ovl_base
        self.ovl_length = ovl_length

    def chip(self, index):
        return (self.words[self.base + index // 32] >> (index % 32)) & 1

    def ovl(self, period):
        if not self.ovl_length:
            return 0
        return (self.words[self.ovl_base + period // 32] >> (period % 32)) & 1

    def run_from(self, index, count, period=0):
        """Chips and overlay bits of count steps from index in period."""
        chips = []
        ovls = []
        for _ in range(count):
            chips.append(self.chip(index))
            ovls.append(self.ovl(period))
            index += 1
            if index == self.length:
                index = 0
                if self.ovl_length:
                    period = (period + 1) % self.ovl_length
        return chips, ovls

"""Ranging codes from their published definitions, independent of the RTL.

Chips are 0/1 with 1 the code one, which maps to -1 in a replica.
"""
import functools

import numpy as np

# C/A code, IS-GPS-200, Section 3.3.2.3 and Table 3-Ia
CA_LENGTH = 1023
CA_CHIP_RATE = 1.023e6
CA_G1_TAPS = (3, 10)
CA_G2_TAPS = (2, 3, 6, 8, 9, 10)

# G2 phase selector taps and G2 delay in chips, PRN 1 to 32
CA_G2_SELECT = (
    (2, 6), (3, 7), (4, 8), (5, 9), (1, 9), (2, 10), (1, 8), (2, 9),
    (3, 10), (2, 3), (3, 4), (5, 6), (6, 7), (7, 8), (8, 9), (9, 10),
    (1, 4), (2, 5), (3, 6), (4, 7), (5, 8), (6, 9), (1, 3), (4, 6),
    (5, 7), (6, 8), (7, 9), (8, 10), (1, 6), (2, 7), (3, 8), (4, 9),
)
CA_G2_DELAY = (
    5, 6, 7, 8, 17, 18, 139, 140, 141, 251, 252, 254, 255, 256, 257, 258,
    469, 470, 471, 472, 473, 474, 509, 512, 513, 514, 515, 516, 859, 860, 861, 862,
)

# first ten chips in octal, Table 3-Ia
CA_FIRST_CHIPS = (
    0o1440, 0o1620, 0o1710, 0o1744, 0o1133, 0o1455, 0o1131, 0o1454,
    0o1626, 0o1504, 0o1642, 0o1750, 0o1764, 0o1772, 0o1775, 0o1776,
    0o1156, 0o1467, 0o1633, 0o1715, 0o1746, 0o1763, 0o1063, 0o1706,
    0o1743, 0o1761, 0o1770, 0o1774, 0o1127, 0o1453, 0o1625, 0o1712,
)

# L2C, IS-GPS-200, Section 3.3.2.4 and Table 3-IIa
L2C_CHIP_RATE = 511.5e3
CM_LENGTH = 10230
CL_LENGTH = 767250
L2C_POLY_TAPS = (3, 4, 5, 6, 9, 11, 13, 16, 19, 21, 24, 27)
L2C_STAGES = 27

# CM initial, CL initial, CM end, CL end states (octal), PRN 1 to 37
L2C_STATES = (
    (0o742417664, 0o624145772, 0o552566002, 0o267724236),
    (0o756014035, 0o506610362, 0o034445034, 0o167516066),
    (0o002747144, 0o220360016, 0o723443711, 0o771756405),
    (0o066265724, 0o710406104, 0o511222013, 0o047202624),
    (0o601403471, 0o001143345, 0o463055213, 0o052770433),
    (0o703232733, 0o053023326, 0o667044524, 0o761743665),
    (0o124510070, 0o652521276, 0o652322653, 0o133015726),
    (0o617316361, 0o206124777, 0o505703344, 0o610611511),
    (0o047541621, 0o015563374, 0o520302775, 0o352150323),
    (0o733031046, 0o561522076, 0o244205506, 0o051266046),
    (0o713512145, 0o023163525, 0o236174002, 0o305611373),
    (0o024437606, 0o117776450, 0o654305531, 0o504676773),
    (0o021264003, 0o606516355, 0o435070571, 0o272572634),
    (0o230655351, 0o003037343, 0o630431251, 0o731320771),
    (0o001314400, 0o046515565, 0o234043417, 0o631326563),
    (0o222021506, 0o671511621, 0o535540745, 0o231516360),
    (0o540264026, 0o605402220, 0o043056734, 0o030367366),
    (0o205521705, 0o002576207, 0o731304103, 0o713543613),
    (0o064022144, 0o525163451, 0o412120105, 0o232674654),
    (0o120161274, 0o266527765, 0o365636111, 0o641733155),
    (0o044023533, 0o006760703, 0o143324657, 0o730125345),
    (0o724744327, 0o501474556, 0o110766462, 0o000316074),
    (0o045743577, 0o743747443, 0o602405203, 0o171313614),
    (0o741201660, 0o615534726, 0o177735650, 0o001523662),
    (0o700274134, 0o763621420, 0o630177560, 0o023457250),
    (0o010247261, 0o720727474, 0o653467107, 0o330733254),
    (0o713433445, 0o700521043, 0o406576630, 0o625055726),
    (0o737324162, 0o222567263, 0o221777100, 0o476524061),
    (0o311627434, 0o132765304, 0o773266673, 0o602066031),
    (0o710452007, 0o746332245, 0o100010710, 0o012412526),
    (0o722462133, 0o102300466, 0o431037132, 0o705144501),
    (0o050172213, 0o255231716, 0o624127475, 0o615373171),
    (0o500653703, 0o437661701, 0o154624012, 0o041637664),
    (0o755077436, 0o717047302, 0o275636742, 0o100107264),
    (0o136717361, 0o222614207, 0o644341556, 0o634251723),
    (0o756675453, 0o561123307, 0o514260662, 0o257012032),
    (0o435506112, 0o240713073, 0o133501670, 0o703702423),
)

# L5, IS-GPS-705, Section 3.3.2.2 and Table 3-Ia
L5_CHIP_RATE = 10.23e6
L5_LENGTH = 10230
L5_STAGES = 13
L5_XA_TAPS = (9, 10, 12, 13)
L5_XB_TAPS = (1, 3, 4, 6, 7, 8, 12, 13)
L5_XA_RESET = 8190

# I5 and Q5 XB advance in chips, and the XB initial states as printed
# (stage 1 leftmost), PRN 1 to 37
L5_XB = (
    (266, 1701, 0b0101011100100, 0b1001011001100),
    (365, 323, 0b1100000110101, 0b0100011110110),
    (804, 5292, 0b0100000001000, 0b1111000100011),
    (1138, 2020, 0b1011000100110, 0b0011101101010),
    (1509, 5429, 0b1110111010111, 0b0011110110010),
    (1559, 7136, 0b0110011111010, 0b0101010101001),
    (1756, 1041, 0b1010010011111, 0b1111110000001),
    (2084, 5947, 0b1011110100100, 0b0110101101000),
    (2170, 4315, 0b1111100101011, 0b1011101000011),
    (2303, 148, 0b0111111011110, 0b0010010000110),
    (2527, 535, 0b0000100111010, 0b0001000000101),
    (2687, 1939, 0b1110011111001, 0b0101011000101),
    (2930, 5206, 0b0001110011100, 0b0100110100101),
    (3471, 5910, 0b0100000100111, 0b1010000111111),
    (3940, 3595, 0b0110101011010, 0b1011110001111),
    (4132, 5135, 0b0001111001001, 0b1101001011111),
    (4332, 6082, 0b0100110001111, 0b1110011001000),
    (4924, 6990, 0b1111000011110, 0b1011011100100),
    (5343, 3546, 0b1100100011111, 0b0011001011011),
    (5443, 1523, 0b0110101101101, 0b1100001110001),
    (5641, 4548, 0b0010000001000, 0b0110110010000),
    (5816, 4484, 0b1110111101111, 0b0010110001110),
    (5898, 1893, 0b1000011111110, 0b1000101111101),
    (5918, 3961, 0b1100010110100, 0b0110111110011),
    (5955, 7106, 0b1101001101101, 0b0100010011011),
    (6243, 5299, 0b1010110010110, 0b0101010111100),
    (6345, 4660, 0b0101011011110, 0b1000011111010),
    (6477, 276, 0b0111101010110, 0b1111101000010),
    (6518, 4389, 0b0101111100001, 0b0101000100100),
    (6875, 3783, 0b1000010110111, 0b1000001111001),
    (7168, 1591, 0b0001010011110, 0b0101111100101),
    (7187, 1601, 0b0000010111001, 0b1001000101010),
    (7329, 749, 0b1101010000001, 0b1011001000100),
    (7577, 1387, 0b1101111111001, 0b1111001000100),
    (7720, 1661, 0b1111011011100, 0b0110010110011),
    (7777, 3210, 0b1001011001000, 0b0011110101111),
    (8057, 708, 0b0011010010000, 0b0010011010001),
)

# Neuman-Hofman overlays, IS-GPS-705, Sections 3.3.2.3 and 3.3.3.1.2, first bit first
NH10 = (0, 0, 0, 0, 1, 1, 0, 1, 0, 1)
NH20 = (0, 0, 0, 0, 0, 1, 0, 0, 1, 1, 0, 1, 0, 1, 0, 0, 1, 1, 1, 0)

# short test codes: maximal-length registers of 7 and 8 stages
TEST127_TAPS = (6, 7)
TEST255_TAPS = (4, 5, 6, 8)


def fibonacci(taps, state, chips):
    """Fibonacci register with stages 1..n, output from stage n, feedback into stage 1.

    The state is a list of stage values, stage 1 first. Returns the chips and the state
    after the last one.
    """
    stages = list(state)
    out = np.empty(chips, dtype=np.uint8)
    last = len(stages) - 1
    tap_index = [t - 1 for t in taps]
    for k in range(chips):
        out[k] = stages[last]
        feedback = 0
        for t in tap_index:
            feedback ^= stages[t]
        stages = [feedback] + stages[:-1]
    return out, stages


def state_bits(value, stages):
    """Printed register state (stage 1 leftmost, the most significant digit) as a stage list."""
    return [(value >> (stages - 1 - s)) & 1 for s in range(stages)]


def bits_value(stages):
    value = 0
    for bit in stages:
        value = (value << 1) | int(bit)
    return value


def fibonacci_advance(taps, state, chips):
    """Register state after clocking it a number of chips."""
    _, stages = fibonacci(taps, state, chips)
    return stages


def ca_g2_init(prn):
    """G2 state that makes G2 alone give its delayed sequence for this PRN."""
    delay = CA_G2_DELAY[prn - 1]
    return fibonacci_advance(CA_G2_TAPS, [1] * 10, CA_LENGTH - delay)


@functools.lru_cache(maxsize=None)
def _ca(prn):
    g1, _ = fibonacci(CA_G1_TAPS, [1] * 10, CA_LENGTH)
    g2, _ = fibonacci(CA_G2_TAPS, [1] * 10, CA_LENGTH)
    delay = CA_G2_DELAY[prn - 1]
    code = g1 ^ np.roll(g2, delay)
    code.flags.writeable = False
    return code


def ca(prn):
    """C/A code of PRN 1 to 32, G1 XOR the delayed G2."""
    return _ca(prn).copy()


def ca_phase_select(prn):
    """C/A code built the other way, from the two G2 phase selector taps."""
    first, second = CA_G2_SELECT[prn - 1]
    g1 = [1] * 10
    g2 = [1] * 10
    out = np.empty(CA_LENGTH, dtype=np.uint8)
    for k in range(CA_LENGTH):
        out[k] = g1[9] ^ g2[first - 1] ^ g2[second - 1]
        g1 = [g1[2] ^ g1[9]] + g1[:-1]
        feedback = 0
        for t in CA_G2_TAPS:
            feedback ^= g2[t - 1]
        g2 = [feedback] + g2[:-1]
    return out


def l2c_galois(state, chips):
    """L2C modular register, IS-GPS-200 Figure 3-15.

    Bit 0 of the state is the output stage and the register shifts towards it. A one
    shifted out is added into the stage below every tap (x^27 feeds the top stage).
    Returns the chips and the state after the last one.
    """
    mask = 0
    for t in L2C_POLY_TAPS:
        mask |= 1 << (t - 1)
    out = np.empty(chips, dtype=np.uint8)
    for k in range(chips):
        bit = state & 1
        out[k] = bit
        state >>= 1
        if bit:
            state ^= mask
    return out, state


@functools.lru_cache(maxsize=None)
def _l2c(prn, long_code):
    init = L2C_STATES[prn - 1][1 if long_code else 0]
    code, _ = l2c_galois(init, CL_LENGTH if long_code else CM_LENGTH)
    code.flags.writeable = False
    return code


def cm(prn):
    return _l2c(prn, False).copy()


def cl(prn):
    return _l2c(prn, True).copy()


def cm_cl(prn, cl_chips=None):
    """Chip-by-chip multiplex at 1.023 Mchip/s, CM chip first, then CL."""
    cm_code = cm(prn)
    cl_code = cl(prn) if cl_chips is None else cl(prn)[:cl_chips]
    periods = -(-len(cl_code) // CM_LENGTH)
    out = np.empty(2 * len(cl_code), dtype=np.uint8)
    out[0::2] = np.tile(cm_code, periods)[: len(cl_code)]
    out[1::2] = cl_code
    return out


def l5_xb_init(prn, quadrature=False):
    """XB state after the table's advance from all ones, stage 1 first."""
    advance = L5_XB[prn - 1][1 if quadrature else 0]
    return fibonacci_advance(L5_XB_TAPS, [1] * L5_STAGES, advance)


@functools.lru_cache(maxsize=None)
def _l5(prn, quadrature):
    xa_short, _ = fibonacci(L5_XA_TAPS, [1] * L5_STAGES, L5_XA_RESET)
    xa = np.concatenate([xa_short, xa_short[: L5_LENGTH - L5_XA_RESET]])
    xb, _ = fibonacci(L5_XB_TAPS, l5_xb_init(prn, quadrature), L5_LENGTH)
    code = xa ^ xb
    code.flags.writeable = False
    return code


def l5(prn, quadrature=False):
    """I5 (or Q5) code: XA short-cycled to all ones after 8190 chips, XOR the advanced XB."""
    return _l5(prn, quadrature).copy()


def test127(init=0x7F):
    """127-chip m-sequence, 1 + x^6 + x^7."""
    code, _ = fibonacci(TEST127_TAPS, state_bits(init, 7), 127)
    return code


def test255(init=0xFF):
    """255-chip m-sequence, 1 + x^4 + x^5 + x^6 + x^8."""
    code, _ = fibonacci(TEST255_TAPS, state_bits(init, 8), 255)
    return code


def to_replica(chips):
    """Code one to -1, code zero to +1."""
    return 1.0 - 2.0 * np.asarray(chips, dtype=np.float64)


def first_chips_octal(chips, count=10):
    return bits_value(chips[:count])

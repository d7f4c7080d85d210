"""Code memory images, BOC subcarriers, MBOC waveforms and the memory-code start checks."""
import numpy as np

MEM_WORDS = 8192
MEM_BITS = 32 * MEM_WORDS
OVL_MLEN_MAX = 2048

# standard lengths of the memory codes we stand in for
E1_LENGTH = 4092
L1C_LENGTH = 10230
E1C_OVERLAY = 25
L1C_OVERLAY = 1800

# push refusals after SLOT_KEEP
REFUSE_MEM_RATE, REFUSE_MEM_RANGE, REFUSE_MEM_OVL, REFUSE_BOC_RATE = 21, 22, 23, 24

# channel REFUSE reasons
CHANNEL_BUSY, CHANNEL_BOTH_CODES, CHANNEL_MEM_RANGE, CHANNEL_MEM_OVL, CHANNEL_BOC_RATE, CHANNEL_JUMP = 1, 2, 3, 4, 5, 6

# BOC rate limits on BOC_K x CHIP_RATE and BOC_K x CODE_FREQ
# BOC(1,1) at 4.092 Msps runs at exactly two points per half-period, so both limits leave 2^-11 above
# two for a positive code Doppler.
PUSH_BOC_RATE_MAX = (1 << 27) + (1 << 16)
CHANNEL_BOC_RATE_MAX = (1 << 31) + (1 << 20)

# MBOC power split (Galileo OS SIS ICD, section 2.3.3 E1 signal; IS-GPS-800, L1C pilot TMBOC;
# BDS-SIS-ICD-B1C, B1C pilot QMBOC)
CBOC_WIDE = 1.0 / 11.0
MBOC_WIDE = 4.0 / 33.0
TMBOC_WIDE_CHIPS = (0, 4, 6, 29)
TMBOC_GROUP = 33


# memory image

def pack_chips(chips):
    """Words holding these chips, chip i in bit (i mod 32) of word i / 32; the last word is zero-filled."""
    chips = np.asarray(chips, dtype=np.uint64) & np.uint64(1)
    words = -(-len(chips) // 32)
    padded = np.zeros(32 * words, dtype=np.uint64)
    padded[: len(chips)] = chips
    weights = np.uint64(1) << np.arange(32, dtype=np.uint64)
    return [int(w) for w in (padded.reshape(words, 32) * weights).sum(axis=1)]


def unpack_words(words, count):
    words = np.asarray(words, dtype=np.uint64)
    bits = (words[:, None] >> np.arange(32, dtype=np.uint64)) & np.uint64(1)
    return bits.reshape(-1)[:count].astype(np.uint8)


class Memory:
    """The 8192 x 32 code memory as firmware loads it. Words never written read as ``fill``."""

    def __init__(self, fill=0):
        self.words = np.full(MEM_WORDS, fill & 0xFFFFFFFF, dtype=np.uint64)

    @classmethod
    def from_dict(cls, image, fill=0):
        memory = cls(fill)
        for address, word in image.items():
            memory.write(address, word)
        return memory

    def write(self, address, word):
        self.words[address % MEM_WORDS] = word & 0xFFFFFFFF

    def read(self, address):
        return int(self.words[address % MEM_WORDS])

    def load(self, base, chips):
        """Store a chip sequence from word ``base`` on; returns the words written as {address: word}."""
        written = {}
        for offset, word in enumerate(pack_chips(chips)):
            self.write(base + offset, word)
            written[(base + offset) % MEM_WORDS] = word
        return written

    def bits(self, base, index):
        """Bit (index mod 32) of word base + index / 32, for an array of indices."""
        index = np.asarray(index, dtype=np.int64)
        words = self.words[(base + (index >> 5)) % MEM_WORDS]
        return ((words >> (index & 31).astype(np.uint64)) & np.uint64(1)).astype(np.uint8)


def as_memory(image):
    if image is None or isinstance(image, Memory):
        return image
    if isinstance(image, dict):
        return Memory.from_dict(image)
    memory = Memory()
    memory.words[:] = np.asarray(image, dtype=np.uint64) & np.uint64(0xFFFFFFFF)
    return memory


def words_used(base, length):
    """Memory words a code or overlay of this many chips or bits occupies."""
    return [(base + w) % MEM_WORDS for w in range(-(-length // 32))]


# seeded stand-ins for the memory codes

def random_chips(length, seed):
    return np.random.default_rng(seed).integers(0, 2, length, dtype=np.uint8)


def e1_like(seed):
    return random_chips(E1_LENGTH, seed)


def l1c_like(seed):
    return random_chips(L1C_LENGTH, seed)


def overlay_like(length, seed):
    return random_chips(length, seed)


# subcarrier, bit-exact

def subcarrier_sign(phi, k, cosine=False):
    """Sign (+1 or -1) of the subcarrier at sub-chip phase phi (0 to 255, 1/256 chip)."""
    phi = np.asarray(phi, dtype=np.int64)
    if k == 0:
        return np.ones(phi.shape, dtype=np.int64)
    product = phi * k + (128 if cosine else 0)
    return 1 - 2 * ((product >> 8) & 1)


def code_block_phase(g, chip_rate):
    """Sub-chip phase of code block point g: bits [27:20] of (g x CHIP_RATE) mod 2^28."""
    g = np.asarray(g, dtype=np.int64)
    return ((g * chip_rate) >> 20) & 0xFF


def tap_phase(frac, offset):
    """Sub-chip phase of a tracking tap: ((f >> 24) + delta) mod 256."""
    return ((np.asarray(frac, dtype=np.int64) >> 24) + offset) & 0xFF


# subcarrier, floating point

def subcarrier(fraction, k, cosine=False):
    """Square subcarrier at chip fraction 0 <= x < 1: -1 when floor(xK) (or floor(xK + 1/2)) is odd."""
    fraction = np.asarray(fraction, dtype=np.float64)
    if k == 0:
        return np.ones(fraction.shape)
    half_periods = np.floor(fraction * k + (0.5 if cosine else 0.0)).astype(np.int64)
    return 1.0 - 2.0 * (half_periods & 1)


def boc_m_k(m, n):
    """BOC(m, n) in half-periods per chip: K = 2m / n."""
    k = 2 * m / n
    if k != int(k):
        raise ValueError(f"BOC({m}, {n}) has no whole number of half-periods per chip")
    return int(k)


def mboc_waveform(kind, chip_index, fraction, pilot=True):
    """Real and quadrature spreading waveform of one MBOC component, unit power.

    ``kind`` is "cboc" (Galileo E1, the pilot takes the minus sign), "tmboc" (GPS L1C
    pilot) or "qmboc" (BeiDou B1C pilot, the BOC(6,1) part on the quadrature axis).
    """
    narrow = subcarrier(fraction, 2)
    wide = subcarrier(fraction, 12)
    if kind == "cboc":
        sign = -1.0 if pilot else 1.0
        return np.sqrt(1.0 - CBOC_WIDE) * narrow + sign * np.sqrt(CBOC_WIDE) * wide, np.zeros(np.shape(narrow))
    if kind == "tmboc":
        slot = np.mod(np.asarray(chip_index, dtype=np.int64), TMBOC_GROUP)
        return np.where(np.isin(slot, TMBOC_WIDE_CHIPS), wide, narrow), np.zeros(np.shape(narrow))
    if kind == "qmboc":
        return np.sqrt(1.0 - MBOC_WIDE) * narrow, np.sqrt(MBOC_WIDE) * wide
    raise ValueError(kind)


def spreading(chip_index, fraction, k=0, cosine=False, mboc=None, pilot=True):
    """Complex subcarrier waveform a chip is multiplied by: BOC(K) or one of the MBOC kinds."""
    if mboc is not None:
        real, quad = mboc_waveform(mboc, chip_index, fraction, pilot)
        return real + 1j * quad
    return subcarrier(fraction, k, cosine).astype(np.complex128)


# checks

def push_refusal(field):
    """Refusal 21 to 24 of a descriptor, given its field reader, or 0."""
    mode3 = field("gen_mode") == 3
    chip_rate = field("chip_rate")
    mlen = field("g1_reset") & 0xFFF
    if mode3 and chip_rate > 1 << 28:
        return REFUSE_MEM_RATE
    if mode3 and (field("g1_taps") & 0x1FFF) + field("gen_len") // 32 > MEM_WORDS - 1:
        return REFUSE_MEM_RANGE
    if field("ovl_mem") and (not mode3 or not 1 <= mlen <= OVL_MLEN_MAX
                             or (field("g2_taps") & 0x1FFF) + (mlen - 1) // 32 > MEM_WORDS - 1):
        return REFUSE_MEM_OVL
    if field("boc_k") * chip_rate > PUSH_BOC_RATE_MAX:
        return REFUSE_BOC_RATE
    return 0


def channel_refusal(fields, code_freq):
    """REFUSE reason of a start of an IDLE channel with these generator fields, or 0."""
    mode3 = fields.get("gen_mode", 0) == 3
    mlen = fields.get("g1_reset", 0) & 0xFFF
    if mode3 and (fields.get("g1_taps", 0) & 0x1FFF) + fields["gen_len"] // 32 > MEM_WORDS - 1:
        return CHANNEL_MEM_RANGE
    if fields.get("ovl_mem", 0) and (not mode3 or not 1 <= mlen <= OVL_MLEN_MAX
                                     or (fields.get("g2_taps", 0) & 0x1FFF) + (mlen - 1) // 32 > MEM_WORDS - 1):
        return CHANNEL_MEM_OVL
    if fields.get("boc_k", 0) * (code_freq & 0xFFFFFFFF) > CHANNEL_BOC_RATE_MAX:
        return CHANNEL_BOC_RATE
    return 0


def memory_fields(length, mem_base, overlay_base=None, overlay_len=0, boc_k=2, boc_cos=False):
    """Generator fields of a memory code, with a memory overlay when overlay_len is given."""
    fields = {
        "gen_mode": 3,
        "g1_len": 1,
        "g2_len": 1,
        "g1_taps": mem_base,
        "g1_init": 0,
        "g2_taps": overlay_base or 0,
        "g2_init": 0,
        "gen_len": length - 1,
        "g1_reset": overlay_len,
        "boc_k": boc_k,
        "boc_cos": int(boc_cos),
    }
    if overlay_len:
        fields.update(ovl_en=1, ovl_mem=1)
    return fields

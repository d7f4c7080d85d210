"""Loop-assist reference of the unit bench: one dump at a time, as doc/lpa.rst specifies the engine."""
from dataclasses import dataclass, field

from mgn_model.lpa import MASK32, MOD56, LOW15, HIGH15, Coefficients, Settings, cordic, dll_error, norm_shift

__all__ = ["Coefficients", "Settings", "LoopAssist", "Queue"]


@dataclass
class ChannelState:
    gen: int = None
    w_carr: int = 0
    w_code: int = 0
    prev: tuple = None
    prev_sign: int = 0
    lock_avg: int = 16384
    plock: bool = False
    clock: bool = False
    cn_count: int = 0
    cn_shift: int = 0
    s1: int = 0
    s2: int = 0
    cn0: int = 0
    bins: list = field(default_factory=lambda: [0] * 20)
    total: int = 0
    bitsync: int = None


@dataclass
class Outcome:
    stale: bool = False
    gap: bool = False
    update: tuple = None
    bitsync: int = None
    events: list = field(default_factory=list)


class Queue:
    """The 32-entry dump queue with its per-channel lost flags; the engine side is the bench's timing."""

    def __init__(self, depth=32):
        self.depth = depth
        self.entries = []
        self.lost = [False] * 24
        self.drops = 0

    def push(self, dump):
        if len(self.entries) >= self.depth:
            self.drops += 1
            self.lost[dump.ch] = True
            return False
        dump.lost = self.lost[dump.ch]
        self.lost[dump.ch] = False
        self.entries.append(dump)
        return True

    def pop(self):
        return self.entries.pop(0)


class LoopAssist:
    """Handles dumps that carry their epoch number (``epoch``) and the queue's lost mark (``lost``)."""

    def __init__(self, settings=None):
        self.settings = settings or Settings()
        self.coefficients = [Coefficients() for _ in range(24)]
        self.override = 0
        self.state = [ChannelState() for _ in range(24)]
        self.noted = [None] * 24
        self.counts = dict(stale=0, gap=0, dumps=0)

    def bump(self, channel, trk_gen):
        """An OVERRIDE change: note the generation it leads to."""
        base = self.noted[channel] if self.noted[channel] is not None else trk_gen
        self.noted[channel] = (base + 1) % 16

    def handoff_taken(self, channel):
        self.noted[channel] = None

    def handle(self, dump, trk_gen):
        out = Outcome()
        self.counts["dumps"] += 1
        st = self.state[dump.ch]
        if dump.gen != trk_gen:
            self.counts["stale"] += 1
            out.stale = True
            return out
        if st.gen is None or st.gen != dump.gen:
            fresh = ChannelState(gen=dump.gen, w_carr=(dump.carr_freq << 24) % MOD56,
                                 w_code=(dump.code_freq << 24) % MOD56)
            if st.gen is not None and self.noted[dump.ch] == dump.gen:
                fresh.bins, fresh.total, fresh.bitsync = st.bins, st.total, st.bitsync
            self.noted[dump.ch] = None
            st = self.state[dump.ch] = fresh
        if getattr(dump, "lost", False):
            st.prev = None
        if dump.flags & 1:
            self.counts["gap"] += 1
            out.gap = True
            st.prev = None
            return out
        ms = dump.ms
        settings = self.settings

        # discriminators
        s_p = norm_shift((dump.p_i, dump.p_q))
        i_n, q_n = dump.p_i >> s_p, dump.p_q >> s_p
        e_p, _ = cordic(i_n, q_n)
        e_f = 0
        if st.prev is not None and st.prev[2] == ms:
            cross = st.prev[0] * q_n - st.prev[1] * i_n
            dot = st.prev[0] * i_n + st.prev[1] * q_n
            s_f = norm_shift((dot, cross))
            e_f, _ = cordic(dot >> s_f, cross >> s_f)
        s_el = norm_shift((dump.e_i, dump.e_q, dump.l_i, dump.l_q))
        _, m_e = cordic(dump.e_i >> s_el, dump.e_q >> s_el)
        _, m_l = cordic(dump.l_i >> s_el, dump.l_q >> s_el)
        e_d = dll_error(m_e, m_l)

        # filters
        if not self.override >> dump.ch & 1:
            k = self.coefficients[dump.ch]
            st.w_carr = (st.w_carr + ((e_p * k.ck2) << k.cg) + ((e_f * k.ckf) << k.cg)) % MOD56
            carr = ((st.w_carr + ((e_p * k.ck1) << k.cg) + 2**23) >> 24) & MASK32
            st.w_code = (st.w_code + ((e_d * k.dk2) << k.dg)) % MOD56
            code = ((st.w_code + ((e_d * k.dk1) << k.dg) + 2**23) >> 24) & MASK32
            out.update = (carr, code)

        # phase lock
        st.lock_avg = (st.lock_avg + ((abs(e_p) - st.lock_avg) >> settings.pl_shift)) & 0x7FFF
        if not st.plock and st.lock_avg < settings.pl_on:
            st.plock = True
            out.events.append("lock")
        elif st.plock and st.lock_avg > settings.pl_off:
            st.plock = False
            out.events.append("loss")

        # C/N0
        if st.cn_count == 0:
            st.cn_shift = s_p
        i_w = min(max(dump.p_i >> st.cn_shift, LOW15), HIGH15)
        q_w = min(max(dump.p_q >> st.cn_shift, LOW15), HIGH15)
        st.s1 += abs(i_w)
        st.s2 += i_w * i_w + q_w * q_w
        st.cn_count += 1
        window = settings.window
        if st.cn_count >= window:
            num = st.s1 * st.s1
            den = st.s2 * window - num
            st.cn0 = 65535 if den <= 0 else min(num * 256 // den, 65535)
            st.cn_count, st.s1, st.s2 = 0, 0, 0
            if st.cn0 >= settings.cn_on:
                st.clock = True
            elif st.cn0 < settings.cn_off and st.clock:
                st.clock = False
                out.events.append("cn_loss")

        # bit sync on the dump's own epoch number
        sign = 1 if dump.p_i < 0 else 0
        counts = (ms == 1 and not dump.flags & 3 and st.prev is not None and st.prev[2] == 1
                  and st.bitsync is None)
        if counts and sign != st.prev_sign:
            edge = dump.epoch
            st.bins[edge] += 1
            st.total += 1
            if st.bins[edge] >= settings.bitsync_min and 2 * st.bins[edge] > st.total:
                st.bitsync = edge
                out.bitsync = edge
                out.events.append("bitsync")
            elif st.total >= 255:
                st.bins, st.total = [0] * 20, 0

        st.prev = (i_n, q_n, ms)
        st.prev_sign = sign
        return out

"""Carrier wipe reference, written from doc/wipe.rst with Python integers."""
import math

MASK48 = (1 << 48) - 1
MASK32 = (1 << 32) - 1
TABLE_SIZE = 256
TABLE_AMPLITUDE = 127
CODE_AMPLITUDE = 16384
CODE_BLOCK_EXP = -14
STORE_MAX = 32767
TICKS_PER_SAMPLE = {0: 10, 1: 5, 2: 1, 3: 1}


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def cos_table():
    return [math.floor(TABLE_AMPLITUDE * math.cos(2 * math.pi * m / TABLE_SIZE) + 0.5)
            for m in range(TABLE_SIZE)]


COS = cos_table()


def snap_value(code):
    """2-bit snapshot code: bit 1 sign, bit 0 magnitude."""
    magnitude = 3 if code & 1 else 1
    return -magnitude if code & 2 else magnitude


def first_tick(start_tick, rate):
    ticks = TICKS_PER_SAMPLE[rate]
    return start_tick + (ticks - 1 - start_tick % ticks)


def blocks(cfg):
    """Tags of every block of a job, in wipe order."""
    out = [dict(kind=0, p=0, h=0, s=0, bin=0, seg=0, row=0, last_pass=0, last=0)]
    for p in range(cfg["passes"]):
        for h in range(cfg["planes"]):
            for s in range(cfg["nsub"]):
                last_pass = int(p == cfg["passes"] - 1)
                last = int(last_pass and h == cfg["planes"] - 1 and s == cfg["nsub"] - 1)
                out.append(dict(kind=1, p=p, h=h, s=s, bin=0, seg=0, row=0, last_pass=last_pass,
                                last=last))
    return out


def window(cfg, p, h):
    """Window of block (p, h): first sample, length, request tick and point phase."""
    j0 = p * cfg["P"] + h * cfg["hoff"]
    x0 = j0 * cfg["spp"]
    x1 = (j0 + cfg["P"]) * cfg["spp"]
    n0 = -((-x0) >> 24)
    n1 = -((-x1) >> 24)
    frac = (n0 << 24) - x0
    phi0 = (frac * cfg["point_rate"]) >> 24
    t0 = first_tick(cfg["start_tick"], cfg["rate"])
    tick = (t0 + n0 * TICKS_PER_SAMPLE[cfg["rate"]]) & MASK48
    return dict(j0=j0, n0=n0, length=n1 - n0, tick=tick, phi0=phi0)


def block_freq32(cfg, s):
    return (cfg["carr_freq"] + s * cfg["sub_freq"]) & MASK32


def nco_closed(cfg, s, n):
    """phase48(n) and freq48(n) of sub-offset s from the closed form."""
    f48 = (block_freq32(cfg, s) << 16) & MASK48
    rate48 = signed(cfg["carr_rate"], 32) & MASK48
    phase = ((cfg["carr_phase"] << 16) + n * f48 + rate48 * (n * (n - 1) // 2)) & MASK48
    freq = (f48 + n * rate48) & MASK48
    return phase, freq


def nco_summed(cfg, s, count):
    """phase48(n) for n = 0 .. count by summing the commanded frequency."""
    f48 = block_freq32(cfg, s) << 16
    rate = signed(cfg["carr_rate"], 32)
    phases = []
    phase = cfg["carr_phase"] << 16
    for n in range(count + 1):
        phases.append(phase & MASK48)
        phase += f48 + n * rate
    return phases


def saturate(value):
    return max(-STORE_MAX, min(STORE_MAX, value))


def normalize(store, written_max):
    """Leading one of the maximum in bit 13; a maximum in bit 14 halves with round half up."""
    if written_max >= 1 << 14:
        return [((re + 1) >> 1, (im + 1) >> 1) for re, im in store], 1
    shift = 0 if written_max == 0 else 13 - (written_max.bit_length() - 1)
    out = [(re << shift, im << shift) for re, im in store]
    return out, -shift


def data_block(cfg, sample_at, tag):
    """Wipe, resample and fold one data block. sample_at(n) gives (i code, q code)."""
    n_points = 1 << cfg["log2n"]
    limit = cfg["P"] * n_points
    win = window(cfg, tag["p"], tag["h"])
    phase, freq = nco_closed(cfg, tag["s"], win["n0"])
    rate48 = signed(cfg["carr_rate"], 32) & MASK48

    # exact sums per (period, point)
    sums = {}
    phi = win["phi0"]
    for index in range(win["length"]):
        n = win["n0"] + index
        k = phi >> 28
        if k < limit:
            i_code, q_code = sample_at(n)
            i_val, q_val = snap_value(i_code), snap_value(q_code)
            m = phase >> 40
            c, s = COS[m], COS[(m - 64) % TABLE_SIZE]
            re = i_val * c + q_val * s
            im = q_val * c - i_val * s
            key = (k >> cfg["log2n"], k & (n_points - 1))
            acc = sums.setdefault(key, [0, 0])
            acc[0] += re
            acc[1] += im
        phase = (phase + freq) & MASK48
        freq = (freq + rate48) & MASK48
        phi += cfg["point_rate"]

    # period by period into the store
    store = [(0, 0)] * n_points
    written_max = 0
    saturations = 0
    for period in range(cfg["P"]):
        for point in range(n_points):
            if period > 0 and (period, point) not in sums:
                continue
            add_re, add_im = sums.get((period, point), (0, 0))
            old_re, old_im = store[point] if period > 0 else (0, 0)
            new_re, new_im = saturate(old_re + add_re), saturate(old_im + add_im)
            saturations += (new_re != old_re + add_re) + (new_im != old_im + add_im)
            store[point] = (new_re, new_im)
            written_max = max(written_max, abs(new_re), abs(new_im))
    out, exponent = normalize(store, written_max)
    return dict(out=out, exp=exponent, saturations=saturations, window=win,
                end_phase=phase, end_freq=freq, store=store)


def both_codes(cfg):
    """The generator runs both L2C codes: a nonzero SLOT_KEEP, or mode 2 with L2C_SEL 0."""
    return cfg.get("slot_keep", 0) != 0 or (cfg.get("gen_mode", 0) == 2 and cfg.get("l2c_sel", 0) == 0)


def first_position(cfg):
    """Generator position of CODE_PHASE; with both codes a position is one chip of a pair."""
    return 2 * cfg["code_phase"] if both_codes(cfg) else cfg["code_phase"]


def subcarrier_phi(cfg, g):
    """Sub-chip phase of replica point g in 1/256 chip: bits [27:20] of (g x CHIP_RATE) mod 2^28."""
    return ((g * cfg["chip_rate"]) % (1 << 28)) >> 20


def subcarrier_sign(cfg, phi):
    """-1 when floor(phi K / 256) is odd (sine) or floor(phi K / 256 + 1/2) is odd (cosine)."""
    k = cfg.get("boc_k", 0)
    half_periods = (2 * phi * k + (256 if cfg.get("boc_cos", 0) else 0)) // 512
    return -1 if half_periods % 2 else 1


def code_value(cfg, code, slots, position, g=0):
    """Replica value of one generator position at point g; a dropped slot gives 0."""
    keep = cfg.get("slot_keep", 0)
    slot = slots[position]
    if (keep == 1 and slot == 1) or (keep == 2 and slot == 0):
        return (0, 0)
    chip = -CODE_AMPLITUDE if code[position] else CODE_AMPLITUDE
    return (chip * subcarrier_sign(cfg, subcarrier_phi(cfg, g)), 0)


def code_block(cfg, code, slots=None):
    """Replica block: code and slots list the chips of one code period by generator position."""
    slots = slots or [0] * len(code)
    n_points = 1 << cfg["log2n"]
    out = []
    for k in range(n_points):
        position = (first_position(cfg) + ((k * cfg["chip_rate"]) >> 28)) % len(code)
        out.append(code_value(cfg, code, slots, position, k))
    return dict(out=out, exp=CODE_BLOCK_EXP, saturations=0)


# segmented jobs, from the Segmented jobs section of doc/wipe.rst

def seg_rows(cfg):
    half = (1 << cfg["log2n"]) // 2
    first = cfg["win_start"] // half
    return [(first + q) % cfg["segments"] for q in range(cfg["win_len"] // half)]


def seg_blocks(cfg):
    """Tags of every block of a segmented job, in wipe order."""
    out = []
    rows = seg_rows(cfg)
    for p in range(cfg["passes"]):
        for h in range(cfg["planes"]):
            for j in range(cfg["segments"]):
                out.append(dict(kind=0, p=0, h=0, s=0, bin=0, seg=j, row=0, last_pass=0, last=0))
                for q, rho in enumerate(rows):
                    for r in range(cfg["nrot"]):
                        last_pass = int(p == cfg["passes"] - 1)
                        last = int(last_pass and h == cfg["planes"] - 1 and j == cfg["segments"] - 1
                                   and q == len(rows) - 1 and r == cfg["nrot"] - 1)
                        out.append(dict(kind=1, p=p, h=h, s=0, bin=r, seg=j, row=rho,
                                        last_pass=last_pass, last=last))
    return out


def seg_bin_values(cfg, r):
    """Carrier word, samples per segment and point rate of bin r."""
    rot = signed(cfg["rot_first"], 16) + r * signed(cfg["rot_step"], 16)
    freq32 = (cfg["carr_freq"] + rot * cfg["rot_freq"]) & MASK32
    spp = cfg["spp"] + rot * signed(cfg["code_slip"], 32)
    point_rate = cfg["point_rate"] + ((rot * signed(cfg["sub_slip"], 32)) >> 8)
    return freq32, spp, point_rate


def seg_window(cfg, tag):
    _, spp, point_rate = seg_bin_values(cfg, tag["bin"])
    j0 = tag["p"] + tag["h"] * cfg["hoff"]
    y0 = (j0 * cfg["segments"] + tag["seg"] + tag["row"]) * spp
    y1 = y0 + 2 * spp
    n0 = -((-y0) >> 24)
    n1 = -((-y1) >> 24)
    phi0 = (((n0 << 24) - y0) * point_rate) >> 24
    t0 = first_tick(cfg["start_tick"], cfg["rate"])
    tick = (t0 + n0 * TICKS_PER_SAMPLE[cfg["rate"]]) & MASK48
    return dict(j0=j0, n0=n0, length=n1 - n0, tick=tick, phi0=phi0)


def nco_closed_freq(cfg, freq32, n):
    f48 = (freq32 << 16) & MASK48
    rate48 = signed(cfg["carr_rate"], 32) & MASK48
    phase = ((cfg["carr_phase"] << 16) + n * f48 + rate48 * (n * (n - 1) // 2)) & MASK48
    freq = (f48 + n * rate48) & MASK48
    return phase, freq


def nco_summed_freq(cfg, freq32, count):
    f48 = freq32 << 16
    rate = signed(cfg["carr_rate"], 32)
    phase = cfg["carr_phase"] << 16
    for n in range(count):
        phase += f48 + n * rate
    return phase & MASK48


def seg_data_block(cfg, sample_at, tag):
    """One data block of a segmented job: one period of N points, the bin's own rates."""
    n_points = 1 << cfg["log2n"]
    freq32, _, point_rate = seg_bin_values(cfg, tag["bin"])
    win = seg_window(cfg, tag)
    phase, freq = nco_closed_freq(cfg, freq32, win["n0"])
    rate48 = signed(cfg["carr_rate"], 32) & MASK48
    sums = {}
    phi = win["phi0"]
    for index in range(win["length"]):
        n = win["n0"] + index
        k = phi >> 28
        if k < n_points:
            i_code, q_code = sample_at(n)
            i_val, q_val = snap_value(i_code), snap_value(q_code)
            m = phase >> 40
            c, s = COS[m], COS[(m - 64) % TABLE_SIZE]
            acc = sums.setdefault(k, [0, 0])
            acc[0] += i_val * c + q_val * s
            acc[1] += q_val * c - i_val * s
        phase = (phase + freq) & MASK48
        freq = (freq + rate48) & MASK48
        phi += point_rate
    store = []
    written_max = 0
    saturations = 0
    for point in range(n_points):
        add_re, add_im = sums.get(point, (0, 0))
        new_re, new_im = saturate(add_re), saturate(add_im)
        saturations += (new_re != add_re) + (new_im != add_im)
        store.append((new_re, new_im))
        written_max = max(written_max, abs(new_re), abs(new_im))
    out, exponent = normalize(store, written_max)
    return dict(out=out, exp=exponent, saturations=saturations, window=win, freq32=freq32,
                end_phase=phase, end_freq=freq, store=store)


def seg_code_block(cfg, code, j, p=0, h=0, slots=None):
    """Code block of segment j: the N/2 replica points jH to jH + H - 1. With code planes, plane h
    of pass p starts (p + h) code periods of S x H points later."""
    slots = slots or [0] * len(code)
    half = (1 << cfg["log2n"]) // 2
    first_point = j * half
    if cfg.get("code_planes", 0):
        first_point += (p + h) * cfg["segments"] * half
    out = []
    for k in range(half):
        position = (first_position(cfg) + (((first_point + k) * cfg["chip_rate"]) >> 28)) % len(code)
        out.append(code_value(cfg, code, slots, position, first_point + k))
    return dict(out=out, exp=CODE_BLOCK_EXP, saturations=0)

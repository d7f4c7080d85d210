"""Code memory access and memory-code stimulus of the top bench."""
import numpy as np

import top_fe
import top_jobs
from mgn_model import boc
from mgn_model import fe as model_fe
from mgn_model import firmware as model_fw
from mgn_model import gen as model_gen
from mgn_model import snap as model_snap
from test_top_frontend import arm_capture, session_start

CGEN = 0x3000
MEM_ADDR, MEM_DATA, MEM_WAIT = CGEN + 0x020, CGEN + 0x024, CGEN + 0x028

# MEM_WAIT bounds per requester class, in the field order of the register
WAIT_FIELDS = ("acquisition", "lane channel read", "lane seek fetch", "APB")
WAIT_BOUNDS = (24, 72, 72, 11)


def runs(image):
    """Contiguous address runs of a {address: word} image, as (first address, words)."""
    out = []
    for address in sorted(image):
        if out and out[-1][0] + len(out[-1][1]) == address:
            out[-1][1].append(image[address])
        else:
            out.append((address, [image[address]]))
    return out


async def load_memory(env, image):
    """Write every word of the image through MEM_ADDR and MEM_DATA (the address increments by itself)."""
    for first, words in runs(image):
        await env.apb.write(MEM_ADDR, first)
        for word in words:
            await env.apb.write(MEM_DATA, word)


async def read_memory(env, first, count):
    await env.apb.write(MEM_ADDR, first)
    words = []
    waits = []
    for _ in range(count):
        rdata, error, wait = await env.apb.access(MEM_DATA, False)
        assert not error, f"pslverr on a MEM_DATA read near word {first:#x}"
        words.append(rdata)
        waits.append(wait)
    return words, waits


async def read_waits(env):
    word = await env.apb.read(MEM_WAIT)
    return [(word >> (8 * k)) & 0xFF for k in range(4)]


def check_waits(waits):
    over = [f"{name} {seen} cycles (bound {bound})" for name, seen, bound in zip(WAIT_FIELDS, waits, WAIT_BOUNDS)
            if seen > bound]
    assert not over, "MEM_WAIT above its bound: " + ", ".join(over)


class CodeSet:
    """Seeded memory codes placed one after another in the code memory, with their overlays."""

    def __init__(self, base=0x0100):
        self.memory = boc.Memory()
        self.image = {}
        self.next = base

    def place(self, chips):
        base = self.next
        self.image.update(self.memory.load(base, chips))
        self.next += -(-len(chips) // 32)
        return base

    def code(self, length, seed):
        chips = boc.random_chips(length, seed)
        return chips, self.place(chips)


async def capture_decimated(env, stream, rate, satellites, fe_samples, rng_seed, other_satellites=()):
    """One stream at a decimating rate, captured after a capture of the other stream at 20.46 Msps
    gives the tick of the first input sample (the decimators keep the tick phase).

    Returns the first captured tick, the snapshot codes from it and the threshold.
    """
    other = 1 - stream
    band = model_fw.BAND_L1
    await top_jobs.configure_front_end(env, other, model_fw.RATE_20M, band)
    await top_jobs.configure_front_end(env, stream, rate, band)
    rng = np.random.default_rng(rng_seed)
    ports = model_gen.front_end(model_gen.Stream(rate=model_gen.FS_FE, satellites=list(satellites)), fe_samples, rng,
                                bits=2)
    ports_other = model_gen.front_end(model_gen.Stream(rate=model_gen.FS_FE, satellites=list(other_satellites)),
                                      fe_samples, rng, bits=2)
    played = (ports, ports_other) if stream == 0 else (ports_other, ports)
    old_tag = await arm_capture(env, other, 32)
    setup = top_jobs.StreamSetup(env, stream=stream)
    await setup.play_samples(*played, name=f"boc_samples_{stream}.txt")
    first_tick = await session_start(env, other, old_tag)

    out = model_fe.run_stream(ports.i, ports.q, ports.mode, ports.valid, rate, first_tick=first_tick)
    level = np.sqrt(np.mean(out.i.astype(np.float64) ** 2 + out.q.astype(np.float64) ** 2) / 2.0)
    threshold = int(round(model_gen.SNAP_THRESHOLD * level))
    t0 = await session_start(env, stream, await arm_capture(env, stream, threshold))
    codes_i, codes_q = model_snap.job_samples(out, threshold, t0, rate)
    await top_fe.check_snapshot(env, t0, codes_i, codes_q, count=512)
    return t0, codes_i, codes_q, threshold, setup


def set_field(words, name, value):
    """Descriptor words with one field replaced."""
    words = list(words)
    word, lsb, width = model_fw.FIELDS[name]
    mask = ((1 << width) - 1) << lsb
    whole = words[word] | (words[word + 1] << 32 if lsb + width > 32 else 0)
    whole = (whole & ~mask) | ((value << lsb) & mask)
    words[word] = whole & 0xFFFFFFFF
    if lsb + width > 32:
        words[word + 1] = whole >> 32 & 0xFFFFFFFF
    return words

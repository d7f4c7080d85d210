"""Front-end and snapshot expectations of the top bench."""
import numpy as np

from mgn_model import gen as model_gen

MASK32 = 0xFFFFFFFF


# mixer tables, rounded half away from zero
_PHASES = (np.arange(512) + 0.5) * 2.0 * np.pi / 512.0
COS_TABLE = (np.sign(np.cos(_PHASES)) * np.floor(np.abs(127.0 * np.cos(_PHASES)) + 0.5)).astype(np.int64)
SIN_TABLE = (np.sign(np.sin(_PHASES)) * np.floor(np.abs(127.0 * np.sin(_PHASES)) + 0.5)).astype(np.int64)

def decode(port, mode):
    """Mode decode: b-bit two's complement code to the level (2v + 1) 2^(4 - b)."""
    bits = np.asarray(mode, dtype=np.int64) + 1
    value = np.asarray(port, dtype=np.int64) & ((1 << bits) - 1)
    value = np.where(value >> (bits - 1) & 1, value - (1 << bits), value)
    return (2 * value + 1) << (4 - bits)


def sat8(values):
    return np.clip(values, -128, 127)


def stream_output(played, if_freq=0):
    """Output samples (i, q) of one stream at 20.46 Msps for the played port samples.

    Every missing sample restarts the run, so the NCO phase starts from zero
    again. DC removal is off in the bench and is not modelled.
    """
    valid = np.asarray(played.valid, dtype=np.int64)
    y_i = 16 * decode(played.i, played.mode)
    y_q = 16 * decode(played.q, played.mode)
    out_i, out_q = [], []

    # runs of processed samples between missing ones
    edges = np.flatnonzero(np.diff(np.concatenate([[0], valid, [0]])))
    for start, stop in zip(edges[0::2], edges[1::2]):
        n = np.arange(stop - start, dtype=np.int64)
        p = ((n * (if_freq & 0xFFFFFFFF)) & 0xFFFFFFFF) >> 23
        c, s = COS_TABLE[p], SIN_TABLE[p]
        yi, yq = y_i[start:stop], y_q[start:stop]
        m_i = (yi * c + yq * s + 64) >> 7
        m_q = (yq * c - yi * s + 64) >> 7
        out_i.append(sat8((m_i + 2) >> 2))
        out_q.append(sat8((m_q + 2) >> 2))
    if not out_i:
        empty = np.zeros(0, dtype=np.int64)
        return empty, empty
    return np.concatenate(out_i), np.concatenate(out_q)


def snapshot_codes(played, threshold):
    """2-bit snapshot codes of a 20.46 Msps stream without gaps, played sample 0 first."""
    i_out, q_out = stream_output(played)
    return model_gen.snap_quantize(i_out, threshold), model_gen.snap_quantize(q_out, threshold)


def signature(i_codes, q_codes):
    """Reader 1 signature: sig = rotate_left(sig, 4) XOR {q, i}."""
    sig = 0
    for i, q in zip(np.asarray(i_codes, dtype=np.int64), np.asarray(q_codes, dtype=np.int64)):
        sig = ((sig << 4) | (sig >> 28)) & MASK32
        sig ^= int(q) << 2 | int(i)
    return sig


async def reader1_window(env, tick, length, timeout_cycles=400000):
    """Replay a window through reader 1 into its sink; returns (count, signature, error code)."""
    await env.write("snap", "RD1_CTRL", 1)
    await env.write("snap", "RD1_TICK_LO", tick & MASK32)
    await env.write("snap", "RD1_TICK_HI", tick >> 32)
    await env.write("snap", "RD1_LEN", length)
    await env.write("snap", "RD1_CMD", 1)
    waited = 0
    while (await env.read("snap", "RD1_STATUS")) & 1:
        assert waited < timeout_cycles, "reader 1 window did not finish"
        await env.cycles(200)
        waited += 200
    status = await env.read("snap", "RD1_STATUS")
    return await env.read("snap", "RD1_COUNT"), await env.read("snap", "RD1_SIG"), status >> 4 & 3


async def check_snapshot(env, t0, i_codes, q_codes, count):
    """The first count captured samples equal the expected snapshot codes."""
    got_count, got_sig, error = await reader1_window(env, t0, count)
    assert error == 0, f"reader 1 ended with error {error}"
    assert got_count == count, f"reader 1 delivered {got_count} of {count} samples"
    expected = signature(i_codes[:count], q_codes[:count])
    assert got_sig == expected, (f"snapshot signature 0x{got_sig:08x}, expected 0x{expected:08x}: "
                                 "captured samples differ from the front-end expectation")

"""Notch chain of the front end: bypass, tone removal, restarts on gaps and seeds."""
import numpy as np

from mgn_model import notch

BIN = 100
FREQ = BIN / 1024
SEED = BIN << 22


def tone(count, amplitude=40.0, noise=8.0, freq=FREQ, seed=1):
    rng = np.random.default_rng(seed)
    n = np.arange(count)
    x = amplitude * np.exp(2j * np.pi * freq * n) + noise * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    return np.clip(np.round(x.real), -128, 127).astype(np.int64), np.clip(np.round(x.imag), -128, 127).astype(np.int64)


def engaged_at(index, t=0, freq=SEED):
    return {index: [("seed", t, freq), ("engage", t, True)]}


def depth_db(out, tap, first, last, freq=FREQ):
    return 10 * np.log10(notch.tone_power(out[0][first:last], out[1][first:last], freq)
                         / notch.tone_power(tap[0][first:last], tap[1][first:last], freq))


def test_disengaged_chain_passes_tap():
    tap = tone(3000)
    out = notch.NotchChain().run(*tap, events={100: [("seed", 0, SEED)]})
    assert np.array_equal(out[0], tap[0]) and np.array_equal(out[1], tap[1])


def test_seeded_notch_removes_tone():
    tap = tone(12000)
    out = notch.NotchChain(shift=6, step=12).run(*tap, events=engaged_at(1000))
    assert np.array_equal(out[0][:1000], tap[0][:1000])
    assert depth_db(out, tap, 2000, 12000) < -40.0


def test_first_sample_after_start_is_input():
    tap = tone(3000)
    out = notch.NotchChain(shift=6).run(*tap, events=engaged_at(1000))
    assert abs(out[0][1000] - tap[0][1000]) <= 1 and abs(out[1][1000] - tap[1][1000]) <= 1


def test_gap_restarts_filter_and_keeps_frequency_and_phase():
    count, gap = 8000, 5000
    tap = tone(count)
    flags = np.zeros(count, dtype=bool)
    flags[gap] = True
    plain = notch.NotchChain(shift=6, freeze=True)
    plain.run(*tap, events=engaged_at(1000))
    chain = notch.NotchChain(shift=6, freeze=True)
    out = chain.run(*tap, flags, engaged_at(1000))
    assert chain.notches[0].freq == plain.notches[0].freq == SEED
    assert chain.notches[0].phase == plain.notches[0].phase
    assert abs(out[0][gap] - tap[0][gap]) <= 1 and abs(out[1][gap] - tap[1][gap]) <= 1
    assert chain.notches[0].count == count - gap
    assert depth_db(out, tap, gap + 1000, count) < -40.0


def test_frozen_notch_keeps_seed_and_free_one_follows_offset_tone():
    offset = FREQ + 300e-6
    tap = tone(30000, freq=offset)
    frozen = notch.NotchChain(shift=6, step=12, freeze=True)
    frozen.run(*tap, events=engaged_at(100))
    assert frozen.freqs()[0] == SEED
    free = notch.NotchChain(shift=6, step=12)
    out = free.run(*tap, events=engaged_at(100))
    assert abs(free.freqs()[0] / 2**32 - offset) < 20e-6
    assert depth_db(out, tap, 20000, 30000, offset) < -30.0


def test_disengage_brings_tone_back():
    tap = tone(6000)
    events = engaged_at(500)
    events[4000] = [("engage", 0, False)]
    out = notch.NotchChain().run(*tap, events=events)
    assert np.array_equal(out[0][4000:], tap[0][4000:]) and np.array_equal(out[1][4000:], tap[1][4000:])

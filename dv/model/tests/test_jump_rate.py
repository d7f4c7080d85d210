"""Code jumps of a channel without a subcarrier near one chip step per sample, against the slice rule as written."""
import numpy as np
import pytest

from mgn_model import cgen, codes, jump, trk, trksig

WHOLE = 1 << 32


def plain_phases(start, ticks, words, request, half):
    """Code position × 2^32 before every sample and the slewed ticks, one sample at a time. words lists
    (tick, code word) in force from that tick on."""
    total = (start.chip << 32) + start.code_phase
    left, direction = 0, 0
    phases, slewed = [], []
    for tick in ticks:
        phases.append(total)
        code = [c for t, c in words if t <= tick][-1]
        if request is not None and request[0] <= tick:
            left, direction = half, request[1]
            request = None
        s = 0
        if left:
            bound = WHOLE - code if direction == jump.TOWARD_VE else code
            s = min(left, 2**27, bound)
            left -= s
            slewed.append(tick)
            assert direction == jump.TOWARD_VL or code + s <= WHOLE, "a slewed step past one chip step"
        total += code + (s if direction == jump.TOWARD_VE else -s)
    return phases, slewed


def fast_channel(code_freq, changes=(), jumps=()):
    fields = cgen.test127_fields()
    config = trk.ChannelConfig(fields=fields, spacing_el=64, spacing_v=128)
    start = trk.Start(tick=9, chip=40, code_phase=0x0BAD_F00D, carr_phase=0, carr_freq=0, code_freq=code_freq)
    return trk.Channel(config, start, freq_changes=[(t, 0, c) for t, c in changes], jumps=jumps)


@pytest.mark.parametrize("code_freq, direction, samples", [
    (WHOLE - 2**27, jump.TOWARD_VE, 32),
    (WHOLE - 2**27 + 1, jump.TOWARD_VE, 33),
    (int(0.98 * WHOLE), jump.TOWARD_VE, 50),
    (int(0.995 * WHOLE), jump.TOWARD_VE, 200),
    (WHOLE - 1, jump.TOWARD_VE, WHOLE),
    (int(0.98 * WHOLE), jump.TOWARD_VL, 32),
    (WHOLE - 1, jump.TOWARD_VL, 32),
])
def test_slice_near_one_step(code_freq, direction, samples):
    rng = np.random.default_rng(5)
    signal = trksig.short_code(codes.test127(), chip_rate=0.9 * trksig.TICK_HZ, cn0_dbhz=55.0)
    last = 1_400 if samples < 1_000 else 1_200
    stream = trksig.stream_samples([signal], trksig.RATE_20M, 0, last, rng)
    request = (1001, direction)
    channel = fast_channel(code_freq, jumps=[request])
    ticks = stream.tick[stream.tick >= 9]
    latch_ticks = ticks[::5].tolist()
    result = channel.run(stream, latch_ticks)
    phases, slewed = plain_phases(channel.start, ticks.tolist(), [(9, code_freq)], request, jump.half_period(0))
    begun = channel.jump.begun[0]
    assert begun.tick == slewed[0] == 1001
    if samples < len(ticks):
        assert len(slewed) == samples and begun.end_tick == slewed[-1]
    else:
        # at 2^32 - 1 the slice toward VE is one unit, so the jump outlasts the run
        assert begun.end_tick is None and slewed[-1] == ticks[-1]
    by_tick = dict(zip(ticks.tolist(), phases))
    for tick in latch_ticks:
        latch = result.latches[tick]
        assert latch.code == by_tick[tick] & 0xFFFFFFFF
        assert latch.index == (by_tick[tick] >> 32) % 127


def test_word_change_during_jump():
    """CODE_FREQ written from 0.995 to 0.9 in a jump toward VE: the slices follow the word of each sample."""
    rng = np.random.default_rng(6)
    signal = trksig.short_code(codes.test127(), chip_rate=0.9 * trksig.TICK_HZ, cn0_dbhz=55.0)
    stream = trksig.stream_samples([signal], trksig.RATE_20M, 0, 1_600, rng)
    words = [(9, int(0.995 * WHOLE)), (1040, int(0.9 * WHOLE))]
    request = (1001, jump.TOWARD_VE)
    channel = fast_channel(words[0][1], changes=words[1:], jumps=[request])
    ticks = stream.tick[stream.tick >= 9]
    result = channel.run(stream, ticks[::3].tolist())
    phases, slewed = plain_phases(channel.start, ticks.tolist(), words, request, jump.half_period(0))
    # 39 slices of 2^32 - F, then 2^27 until the rest is slewed
    first = WHOLE - words[0][1]
    assert len(slewed) == 39 + -(-(WHOLE - 39 * first) // 2**27)
    assert channel.jump.begun[0].end_tick == slewed[-1]
    by_tick = dict(zip(ticks.tolist(), phases))
    for tick, latch in result.latches.items():
        assert latch.code == by_tick[tick] & 0xFFFFFFFF
        assert latch.index == (by_tick[tick] >> 32) % 127

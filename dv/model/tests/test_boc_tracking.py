"""Code jump, symbol-length dumps and the side-peak monitor, against plain readings of the BOC document."""
import math

import numpy as np
import pytest

from mgn_model import cgen, codes, jump, lpa, trk, trkloop, trksig


def plain_phases(start, ticks, code_word, requests, half):
    """Code position × 2^32 before every sample, one sample at a time, with jumps as the text gives them."""
    total = (start.chip << 32) + start.code_phase
    pending = sorted(requests)
    left, direction = 0, 0
    phases, slewed = [], []
    for tick in ticks:
        phases.append(total)
        if left == 0 and pending and pending[0][0] <= tick:
            _, direction = pending.pop(0)
            left = half
        s = 0
        if left:
            s = min(left, 2**27) if direction == 0 else min(left, 2**27, code_word)
            left -= s
            slewed.append(tick)
            # a request arriving while this jump is under way is refused
            while pending and pending[0][0] <= tick:
                pending.pop(0)
        total += code_word + (s if direction == 0 else -s)
    return phases, slewed


def short_channel(boc_k=0, dump_ms=1, epoch_ms=1, code_freq=int(0.3 * 2**32), stop_tick=None, jumps=()):
    fields = cgen.test127_fields()
    fields["boc_k"] = boc_k
    config = trk.ChannelConfig(fields=fields, dump_ms=dump_ms, epoch_ms=epoch_ms, spacing_el=64, spacing_v=128)
    start = trk.Start(tick=9, chip=120, code_phase=0x1234_5678, carr_phase=0, carr_freq=0, code_freq=code_freq)
    return trk.Channel(config, start, stop_tick=stop_tick, jumps=jumps)


def quiet_stream(last_tick, rng, rate=trksig.RATE_20M):
    signal = trksig.short_code(codes.test127(), chip_rate=0.3 * trksig.TICK_HZ, cn0_dbhz=55.0, doppler=0.0)
    return trksig.stream_samples([signal], rate, 0, last_tick, rng)


def test_half_period():
    assert jump.half_period(2) == 2**31
    assert jump.half_period(0) == 2**32
    assert jump.half_period(12) == round(2**32 / 12) == 357_913_941
    for k in range(1, 16):
        assert jump.half_period(k) == round(2**32 / k)


@pytest.mark.parametrize("boc_k, direction, code_freq, samples", [
    (2, jump.TOWARD_VE, int(0.3 * 2**32), 16),
    (2, jump.TOWARD_VL, int(0.3 * 2**32), 16),
    (2, jump.TOWARD_VL, 2**26, 32),
    (12, jump.TOWARD_VE, 2**25, 3),
    (0, jump.TOWARD_VL, int(0.3 * 2**32), 32),
])
def test_jump_slews_one_half_period(boc_k, direction, code_freq, samples):
    rng = np.random.default_rng(3)
    stream = quiet_stream(4000, rng)
    requests = [(1001, direction)]
    channel = short_channel(boc_k=boc_k, code_freq=code_freq, jumps=requests)
    ticks = stream.tick[stream.tick >= 9]
    latch_ticks = ticks[::7].tolist()
    result = channel.run(stream, latch_ticks)
    phases, slewed = plain_phases(channel.start, ticks.tolist(), code_freq, requests, jump.half_period(boc_k))
    assert len(slewed) == samples
    assert channel.jump.begun[0].tick == slewed[0] == 1001
    assert channel.jump.begun[0].end_tick == slewed[-1]
    by_tick = dict(zip(ticks.tolist(), phases))
    for tick in latch_ticks:
        latch = result.latches[tick]
        assert latch.code == by_tick[tick] & 0xFFFFFFFF
        assert latch.index == (by_tick[tick] >> 32) % 127
    after = ticks[-1].item()
    plain_end = by_tick[after] - phases[0]
    assert plain_end == code_freq * (len(ticks) - 1) + (1 if direction == 0 else -1) * jump.half_period(boc_k)


def test_jump_dumps_match_plain_sums_and_carry_the_flag():
    """A whole-chip jump (no subcarrier) across a dump boundary: sums from the plain phases, both dumps flagged."""
    rng = np.random.default_rng(5)
    stream = quiet_stream(6000, rng)
    ticks = stream.tick[stream.tick >= 9].tolist()
    code_word = int(0.3 * 2**32)
    base = short_channel(code_freq=code_word).run(stream)
    boundary = base.dumps[2].tick
    requests = [(boundary - 10, jump.TOWARD_VE)]
    channel = short_channel(code_freq=code_word, jumps=requests)
    dumps = channel.run(stream).dumps
    phases, slewed = plain_phases(channel.start, ticks, code_word, requests, 2**32)
    chips = 1 - 2 * codes.test127().astype(np.int64)
    x = dict(zip(stream.tick.tolist(), zip(stream.i.tolist(), stream.q.tolist())))
    for dump in dumps[:6]:
        sums = [0] * 10
        for tick, total in zip(ticks, phases):
            if dump.first_tick <= tick <= dump.tick:
                top = (total & 0xFFFFFFFF) >> 24
                w_i, w_q = x[tick]
                w_i, w_q = (w_i * 127 + 64) >> 7, (w_q * 127 + 64) >> 7
                for k, offset in enumerate((128, 64, 0, -64, -128)):
                    r = chips[((total >> 32) + math.floor((top + offset) / 256)) % 127]
                    sums[2 * k] += int(r) * w_i
                    sums[2 * k + 1] += int(r) * w_q
        assert dump.sums == tuple(sums)
        holds = any(dump.first_tick <= t <= dump.tick for t in slewed)
        assert dump.jump == holds
        assert dump.bus_flags >> 4 & 1 == holds
    assert [d.jump for d in dumps[:5]] == [False, False, True, True, False]


def test_refusals_and_cancel():
    rng = np.random.default_rng(6)
    stream = quiet_stream(5000, rng)
    requests = [(5, 0), (1501, 1), (1510, 0), (2500, 0), (4001, 1)]
    channel = short_channel(boc_k=2, stop_tick=4000, jumps=requests)
    channel.run(stream)
    assert [j.tick for j in channel.jump.begun] == [1501, 2500]
    assert sorted(channel.jump.refused) == [(5, 0), (1510, 0), (4001, 1)]


def test_stop_during_a_jump_ends_it_with_the_run():
    rng = np.random.default_rng(6)
    stream = quiet_stream(3000, rng)
    channel = short_channel(boc_k=2, code_freq=2**22, stop_tick=1520, jumps=[(1501, 1)])
    channel.run(stream)
    assert channel.jump.begun[0].tick == 1501
    assert channel.jump.under_way()
    assert channel.jump.begun[0].end_tick is None


@pytest.mark.parametrize("epoch_ms, dump_ms", [(4, 1), (10, 1), (4, 5)])
def test_symbol_length_dumps(epoch_ms, dump_ms):
    rng = np.random.default_rng(9)
    stream = quiet_stream(9000, rng)
    channel = short_channel(dump_ms=dump_ms, epoch_ms=epoch_ms)
    assert channel.config.ctrl_word(0) >> 27 == epoch_ms
    dumps = channel.run(stream).dumps
    assert len(dumps) >= 3
    for dump in dumps:
        assert dump.ms == dump_ms
        assert dump.bus_ms == epoch_ms * dump_ms
        assert dump.flags & 2
        bus = trkloop.BusDump.from_model(0, dump)
        assert bus.ms == epoch_ms * dump_ms and bus.flags & 2
        assert bus.epoch == (dump.epoch - dump_ms) % 20


def bus(ch=0, gen=1, ve=(0, 0), vl=(0, 0), p=(0, 0), flags=0, lost=False, boc=True, ms=1, epoch=1):
    return trkloop.BusDump(ch=ch, gen=gen, ms=ms, flags=flags, e_i=0, e_q=0, p_i=p[0], p_q=p[1], l_i=0, l_q=0,
                           carr_freq=0, code_freq=0, epoch=epoch, lost=lost, ve_i=ve[0], ve_q=ve[1], vl_i=vl[0],
                           vl_q=vl[1], boc=boc)


def test_side_wins_at_the_margin():
    assert lpa.side_wins(1_500_000, 0, 1_000_000, 128) is None
    assert lpa.side_wins(1_500_001, 0, 1_000_000, 128) == 0
    assert lpa.side_wins(0, 1_500_001, 1_000_000, 128) == 1
    assert lpa.side_wins(2_000_000, 2_000_001, 1_000_000, 0) == 1
    assert lpa.side_wins(2_000_000, 2_000_000, 1_000_000, 0) == 0
    assert lpa.side_wins(5, 5, 0, 255) == 0
    assert lpa.side_wins(0, 0, 0, 0) is None


def test_window_shift_and_powers():
    assert lpa.spm_shift((4095, -4096, 0, 0, 0, 0)) == 0
    assert lpa.spm_shift((4096, 0, 0, 0, 0, 0)) == 1
    assert lpa.spm_shift((2**31 - 1, -2**31, 0, 0, 0, 0)) == 19
    # a later dump 8 times larger saturates at the 15-bit limits
    assert lpa.spm_power(8 * 4000, -8 * 4000, 0) == 16383**2 + 16384**2


def test_monitor_window_event_and_jump():
    assist = lpa.LoopAssist()
    assist.monitor.configure(0, on=True, window=4, margin=64)
    side = (400, 300)
    prompt = (200, 150)
    outs = [assist.handle(bus(ve=side, vl=(10, 0), p=prompt), 1) for _ in range(4)]
    assert [o.side_peak for o in outs[:3]] == [None] * 3
    event = outs[3].side_peak
    assert event.direction == 0 and not event.override and event.jump == (0, 1, 0)
    assert assist.monitor.status[0].word() == 1
    # under override only the event; the OVERRIDE write brings generation 2
    assist.override = 1
    assist.bump(0, 1)
    outs = [assist.handle(bus(vl=side, p=prompt, gen=2), 2) for _ in range(4)]
    event = outs[3].side_peak
    assert event.direction == 1 and event.override and event.jump is None
    assert assist.monitor.status[0].word() == 2 | 1 << 8 | 1 << 9


@pytest.mark.parametrize("breaker", ["gap", "jump", "stale", "lost", "gen", "off", "not_boc"])
def test_monitor_window_restarts(breaker):
    assist = lpa.LoopAssist()
    assist.monitor.configure(0, on=True, window=3, margin=0)
    side, prompt = (400, 0), (100, 0)
    assist.handle(bus(ve=side, p=prompt), 1)
    assist.handle(bus(ve=side, p=prompt), 1)
    counted = breaker in ("lost", "gen")
    gen = 2 if breaker == "gen" else 1
    if breaker == "off":
        assist.monitor.configure(0, on=False, window=3)
    kinds = dict(gap=dict(flags=1), jump=dict(flags=16), stale=dict(gen=3), lost=dict(lost=True),
                 gen=dict(gen=2), off=dict(), not_boc=dict(boc=False))
    out = assist.handle(bus(ve=side, p=prompt, **kinds[breaker]), 1 if breaker == "stale" else gen)
    assert out.side_peak is None
    assist.monitor.configure(0, on=True, window=3)
    outs = [assist.handle(bus(ve=side, p=prompt, gen=gen), gen) for _ in range(3)]
    closes = [o.side_peak is not None for o in outs]
    assert closes == ([False, True, False] if counted else [False, False, True])


def test_events_stop_at_255_and_window_zero_acts_as_one():
    assist = lpa.LoopAssist()
    assist.override = 1 << 5
    assist.monitor.configure(5, on=True, window=0, margin=0)
    for _ in range(300):
        assist.handle(bus(ch=5, vl=(9, 9), p=(1, 1)), 1)
    assert assist.monitor.status[5].events == 255


def test_monitor_waits_for_its_jump():
    assist = lpa.LoopAssist()
    monitor = assist.monitor
    monitor.configure(0, on=True, window=2, margin=0)
    side, prompt = (400, 0), (100, 0)
    outs = [assist.handle(bus(ve=side, p=prompt), 1) for _ in range(2)]
    assert outs[1].side_peak.jump == (0, 1, 0)

    # dumps queued before the jump are ignored and leave no window behind
    outs = [assist.handle(bus(ve=side, p=prompt), 1) for _ in range(5)]
    assert all(o.side_peak is None for o in outs)
    assert monitor.waiting[0] == 1 and monitor.windows[0] is None and monitor.status[0].events == 1

    # the first flagged dump ends the wait and is not counted itself
    assert assist.handle(bus(ve=side, p=prompt, flags=16), 1).side_peak is None
    assert monitor.waiting[0] is None and monitor.windows[0] is None
    outs = [assist.handle(bus(ve=side, p=prompt), 1) for _ in range(2)]
    assert outs[0].side_peak is None and outs[1].side_peak.jump == (0, 1, 0)
    assert monitor.status[0].events == 2


def test_monitor_wait_ends_on_another_generation():
    assist = lpa.LoopAssist()
    monitor = assist.monitor
    monitor.configure(0, on=True, window=2, margin=0)
    side, prompt = (400, 0), (100, 0)
    for _ in range(2):
        assist.handle(bus(ve=side, p=prompt), 1)
    assert monitor.waiting[0] == 1

    # a refused request: mgn_trk restarts the channel, and its stale dumps still wait
    assert assist.handle(bus(ve=side, p=prompt), 2).side_peak is None
    assert monitor.waiting[0] == 1

    # the first dump of the new generation ends the wait and opens the window
    assert assist.handle(bus(ve=side, p=prompt, gen=2), 2).side_peak is None
    assert monitor.waiting[0] is None and monitor.windows[0].count == 1
    out = assist.handle(bus(ve=side, p=prompt, gen=2), 2)
    assert out.side_peak.jump == (0, 2, 0) and monitor.waiting[0] == 2


def test_dropped_jump_dump_ends_the_wait_through_the_next_dump():
    assist = lpa.LoopAssist()
    monitor = assist.monitor
    monitor.configure(0, on=True, window=2, margin=0)
    queue = lpa.DumpQueue()
    side, prompt = (400, 0), (100, 0)

    def drain():
        outs = []
        while (entry := queue.take()) is not None:
            outs.append((entry, assist.handle(entry, 1).side_peak))
        return outs

    for _ in range(2):
        queue.push(bus(ve=side, p=prompt))
    assert drain()[-1][1].jump == (0, 1, 0) and monitor.waiting[0] == 1

    # dumps of channel 0 from before the jump and of channel 1 fill the queue under HOLD
    queue.hold = True
    for k in range(lpa.QUEUE_DEPTH):
        assert queue.push(bus(ch=k % 2, ve=side, p=prompt))
    assert not queue.push(bus(ve=side, p=prompt, flags=16))
    assert not queue.push(bus(ve=side, p=prompt))
    assert queue.dropped == 2 and queue.lost[0] and queue.jump[0] and not queue.jump[1]

    # the next dump of channel 0 that enters carries the mark and the flag, and clears both
    queue.hold = False
    outs = drain()
    assert all(o is None for _, o in outs) and monitor.waiting[0] == 1
    carried = bus(ve=side, p=prompt)
    assert queue.push(carried)
    entry = queue.entries[-1]
    assert entry.lost and entry.flags == 16 and not queue.lost[0] and not queue.jump[0]
    assert carried.flags == 0, "the queue changed the flags of the dump it was sent"
    assert drain() == [(entry, None)] and monitor.waiting[0] is None and monitor.windows[0] is None

    # the monitor judges the channel again from the dump after it
    for _ in range(2):
        queue.push(bus(ve=side, p=prompt))
    outs = drain()
    assert [d.flags for d, _ in outs] == [0, 0] and not any(d.lost for d, _ in outs)
    assert outs[0][1] is None and outs[1][1].jump == (0, 1, 0) and monitor.status[0].events == 2


def test_dump_dropped_without_jump_carries_only_the_lost_mark():
    queue = lpa.DumpQueue()
    queue.hold = True
    for k in range(lpa.QUEUE_DEPTH):
        queue.push(bus(ch=3, flags=16 if k == 0 else 0))
    assert not queue.push(bus(ch=3, flags=1))
    assert queue.lost[3] and not queue.jump[3]
    queue.hold = False
    queue.take()
    after = bus(ch=3)
    assert queue.push(after) and after.lost and after.flags == 0

    # a dropped jump dump of one channel marks no other channel
    queue.hold = True
    assert not queue.push(bus(ch=3, flags=16)) and not queue.push(bus(ch=4))
    queue.hold = False
    queue.take()
    queue.take()
    assert queue.push(bus(ch=4)) and queue.push(bus(ch=3))
    other, own = queue.entries[-2:]
    assert (other.lost, other.flags, own.lost, own.flags) == (True, 0, True, 16)


def test_monitor_does_not_wait_under_override():
    assist = lpa.LoopAssist()
    assist.override = 1
    assist.monitor.configure(0, on=True, window=2, margin=0)
    side, prompt = (0, 400), (100, 0)
    outs = [assist.handle(bus(vl=side, p=prompt), 1) for _ in range(6)]
    assert [o.side_peak is not None for o in outs] == [False, True] * 3
    assert all(o.side_peak.jump is None for o in outs[1::2])
    assert assist.monitor.waiting[0] is None and assist.monitor.status[0].events == 3


def test_symbol_dumps_in_the_engine():
    assist = lpa.LoopAssist(lpa.Settings(cn_log2w=2))
    outs = [assist.handle(bus(p=(3000, 40 * (-1) ** k), ms=4, flags=2, boc=False), 1) for k in range(4)]
    assert outs[0].events == ["bitsync"] and outs[0].bitsync is None
    assert assist.state[0].bitsync == 0 and sum(assist.state[0].bins) == 0
    assert all("bitsync" not in o.events for o in outs[1:])
    st = assist.state[0]
    window = [(3000, 40 * (-1) ** k) for k in range(4)]
    s1 = sum(abs(i) for i, _ in window)
    s2 = sum(i * i + q * q for i, q in window)
    s3 = sum(q if i >= 0 else -q for i, q in window)
    assert st.cn0 == lpa.cn0_dbhz(s1 * s1, 4 * s2 - s1 * s1 - s3 * s3, 4)
    assert lpa.dump_offset(4) == 6139 and lpa.dump_offset(10) == 5120

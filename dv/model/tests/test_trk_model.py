"""Tracking and loop-assist model: a plain per-sample reference, the phase invariant, CORDIC, hand-off
arithmetic and closed-loop behaviour (pull-in, lock, C/N0, loss of lock, bit sync)."""
import math

import numpy as np
import pytest

from mgn_model import cgen, codes, lpa, trk, trkloop, trksig

RATE_2M_HZ = trksig.TICK_HZ / 10


def scalar_reference(config, start, stream, changes, bitsync_edge=None, bitsync_tick=None):
    """One sample at a time, straight from the channel arithmetic, for short runs."""
    gen = cgen.Generator(config.fields, config.l2c_sel)
    cpp = gen.chips_per_period
    chips = gen.chips(0, cpp)
    f = config.fields
    epoch_len = config.epoch_steps or cpp

    def value(position):
        chip = int(chips[position % cpp])
        if config.pilot_wipe and f.get("ovl_en") and f.get("ovl_len"):
            chip ^= f["overlay"] >> ((config.start_period + position // cpp) % f["ovl_len"]) & 1
        if gen.both and config.slot_sel in (1, 2) and position % 2 == (1 if config.slot_sel == 1 else 0):
            return 0
        return 1 - 2 * chip

    carrier = start.carr_phase
    code = (start.chip * (2 if gen.both else 1) << 32) + start.code_phase
    carr_word, code_word = start.carr_freq, start.code_freq
    number = 0
    open_dump = None
    dumps = []
    previous = None
    for tick, x_i, x_q in zip(stream.tick.tolist(), stream.i.tolist(), stream.q.tolist()):
        if tick < start.tick:
            continue
        for at, carr, cod in changes:
            if at == tick:
                carr_word, code_word = carr, cod
        prompt, frac = code >> 32, code & 0xFFFFFFFF
        if previous is not None and prompt != previous and (prompt % cpp) % epoch_len == 0:
            number = (number + 1) % 20
            edge = bitsync_edge if bitsync_tick is not None and tick >= bitsync_tick else None
            if open_dump is not None:
                open_dump["held"] += 1
                if open_dump["held"] >= config.dump_ms or number == edge:
                    dumps.append((open_dump["sums"], open_dump["last"], open_dump["held"], number))
                    open_dump = None
                else:
                    open_dump["e"] += 1
            if open_dump is None:
                open_dump = dict(held=0, e=0, sums=[0] * 10, bits=config.data_bits, last=None)
        theta = carrier & 0xFFFFFFFF
        m = theta >> 26
        s = math.floor(127 * math.sin(2 * math.pi * m / 64) + 0.5)
        c = math.floor(127 * math.sin(2 * math.pi * ((m + 16) % 64) / 64) + 0.5)
        w_i = (x_i * c + x_q * s + 64) >> 7
        w_q = (x_q * c - x_i * s + 64) >> 7
        if open_dump is not None:
            if config.data_wipe and open_dump["bits"] >> open_dump["e"] & 1:
                w_i, w_q = -w_i, -w_q
            for k, offset in enumerate((config.spacing_v, config.spacing_el, 0, -config.spacing_el,
                                        -config.spacing_v)):
                r = value(prompt + ((frac >> 24) + offset) // 256)
                open_dump["sums"][2 * k] += r * w_i
                open_dump["sums"][2 * k + 1] += r * w_q
            open_dump["last"] = tick
        carr_signed = carr_word - (1 << 32) if carr_word >> 31 else carr_word
        carrier = (carrier + carr_signed) % 2**64
        code += code_word
        previous = prompt
    return dumps


def short_run(rng, pilot=True, data_wipe=False, both=False, slot_sel=0, dump_ms=3):
    if both:
        fields = cgen.l2c_fields(3)
        fields["gen_len"] = 126
        fields["g1_reset"] = 0
        config = trk.ChannelConfig(fields=fields, slot_sel=slot_sel, dump_ms=dump_ms, epoch_steps=100,
                                   spacing_el=200, spacing_v=450)
    else:
        fields = cgen.test127_fields()
        if pilot:
            fields.update(ovl_en=1, ovl_len=5, overlay=0b10110)
        config = trk.ChannelConfig(fields=fields, pilot_wipe=pilot, data_wipe=data_wipe, dump_ms=dump_ms,
                                   start_period=3, spacing_el=77, spacing_v=300, data_bits=0b1011)
    start = trk.Start(tick=37, chip=1, code_phase=0xF0000000, carr_phase=rng.integers(0, 2**32).item(),
                      carr_freq=trk.hz_to_word(2345.0, trksig.TICK_HZ) & 0xFFFFFFFF,
                      code_freq=int(0.85 * 2**32))
    signal = trksig.short_code(codes.test127(), chip_rate=0.85 * trksig.TICK_HZ, cn0_dbhz=60.0, doppler=2300.0,
                               code_phase=1.5)
    stream = trksig.stream_samples([signal], trksig.RATE_20M, 0, 6000, rng)
    return config, start, stream


@pytest.mark.parametrize("variant", [dict(), dict(data_wipe=True, pilot=False), dict(both=True, slot_sel=1),
                                     dict(both=True, slot_sel=0, dump_ms=1)])
def test_model_matches_plain_reference(variant):
    rng = np.random.default_rng(7)
    config, start, stream = short_run(rng, **variant)
    changes = [(1500, (start.carr_freq + 99999) & 0xFFFFFFFF, int(0.6 * 2**32)),
               (3001, start.carr_freq, int(0.97 * 2**32))]
    edge = (2, 3200)
    model = trk.Channel(config, start, freq_changes=changes, bitsync=[(3200, 2)]).run(stream).dumps
    reference = scalar_reference(config, start, stream, changes, *edge)
    assert len(model) == len(reference) >= 5
    for got, (sums, last, held, number) in zip(model, reference):
        assert got.sums == tuple(sums)
        assert (got.tick, got.ms, got.epoch) == (last, held, number)


def test_latched_phase_is_the_integral_of_the_words():
    rng = np.random.default_rng(8)
    config, start, stream = short_run(rng)
    ticks = stream.tick[stream.tick >= start.tick]
    changes = []
    for tick in sorted(rng.choice(ticks[10:-10], 12, replace=False).tolist()):
        changes.append((tick, int(rng.integers(0, 2**32)), int(rng.integers(1, 2**32))))
    epochs = sorted(rng.choice(ticks, 20, replace=False).tolist())
    latches = trk.Channel(config, start, freq_changes=changes).run(stream, epochs).latches
    for tick in epochs:
        carr = start.carr_phase
        code = start.code_phase + (start.chip << 32)
        words = (start.carr_freq, start.code_freq)
        for sample in ticks[ticks < tick].tolist():
            for at, c, k in changes:
                if at == sample:
                    words = (c, k)
            carr += trk.signed32(words[0])
            code += words[1]
        latch = latches[tick]
        assert (latch.cycles << 32 | latch.carr) == carr % 2**64
        assert latch.code == code & 0xFFFFFFFF
        assert latch.index == (code >> 32) % 127


def test_cordic_angle_and_gain():
    rng = np.random.default_rng(9)
    for x, y in rng.integers(-16384, 16384, size=(500, 2)).tolist():
        angle, magnitude = lpa.cordic(x, y)
        if x < 0:
            x, y = -x, -y
        expect = math.atan2(y, x) / (2 * math.pi) * 65536
        # the floor shifts cost accuracy on short vectors, which normalization avoids
        assert abs(angle - expect) <= (12 if math.hypot(x, y) >= 4096 else 64)
        assert abs(magnitude - 1.64676 * math.hypot(x, y)) <= 0.002 * math.hypot(x, y) + 4
    assert lpa.cordic(0, 0) == (0, 0)


def test_reseed_and_release_without_step():
    assist = lpa.LoopAssist()
    assist.coefficients[2] = lpa.Coefficients(ck1=21000, ck2=420, ckf=100, cg=10, dk1=800, dk2=3, dg=8)
    dump = trkloop.BusDump(ch=2, gen=5, ms=1, flags=0, e_i=1000, e_q=0, p_i=3000, p_q=0, l_i=1000, l_q=0,
                           carr_freq=0x12345678, code_freq=0x0800_0000, epoch=1)
    assist.handle(dump, 5)
    assist.override = 1 << 2
    frozen = (assist.state[2].w_carr, assist.state[2].w_code)
    for _ in range(200):
        held = assist.handle(dataclass_replace(dump, p_q=2900, e_i=3000), 5)
        assert held.update is None and held.e_p != 0 and held.e_d != 0
    assert (assist.state[2].w_carr, assist.state[2].w_code) == frozen
    # release: the first dump of the new generation starts from the words firmware left
    dump6 = dataclass_replace(dump, gen=6, carr_freq=0x0BADCAFE, code_freq=0x0801_0000)
    assist.override = 0
    out = assist.handle(dump6, 6)
    fresh = lpa.LoopAssist()
    fresh.coefficients[2] = assist.coefficients[2]
    assert out.update == fresh.handle(dump6, 6).update
    assert abs(trk.signed32(out.update[0] - 0x0BADCAFE)) < 64 and abs(out.update[1] - 0x0801_0000) < 64
    assert assist.handle(dump, 6).stale


def dataclass_replace(item, **changes):
    import dataclasses
    return dataclasses.replace(item, **changes)


def test_handoff_arithmetic_follows_the_signal():
    # job: 1 ms of C/A at 2.046 Msps, 2048 points, carrier +3 kHz and a 20 Hz/s rate
    rate_hz = RATE_2M_HZ
    points = 2048
    spp = 1023 * rate_hz / codes.CA_CHIP_RATE
    job = lpa.JobFields(start_tick=10_000, rate=0, carr_freq=trk.hz_to_word(3000.0, rate_hz) & 0xFFFFFFFF,
                        carr_rate=round(20.0 / rate_hz**2 * 2**48), point_rate=round(points * 2**52 / round(spp * 2**24)),
                        chip_rate=round(1023 * 2**28 / points), gen_len=1022)
    point = 700
    carrier = trk.hz_to_word(3000.0 + 250.0, rate_hz) & 0xFFFFFFFF
    # the reference tick sits on the sample grid (9 modulo 10 at 2.046 Msps)
    ref_tick = 10_009 + 204_600 * 2
    t_start = lpa.start_tick(ref_tick + 400_000, 1000)
    out = lpa.handoff(job, ref_tick, point, carrier, t_start, 0x2A8E4C)
    assert out.result == lpa.TAKEN and out.tick % 10 == 9
    # physical code phase: -(p + 1/2) points at the reference tick, then the mean code rate
    chips_per_point = 1023 / points
    seconds_ref = (ref_tick - job.start_tick) / trksig.TICK_HZ
    f_ref = 3250.0 + 20.0 * seconds_ref
    f_start = f_ref + 20.0 * (t_start - ref_tick) / trksig.TICK_HZ
    rate_mid = codes.CA_CHIP_RATE * (1 + ((f_ref + f_start) / 2) / trksig.L1_HZ)
    chips = -(point + 0.5) * chips_per_point + rate_mid * (t_start - ref_tick) / trksig.TICK_HZ
    got = out.chip + out.code_phase / 2**32
    error = (got - chips) % 1023
    assert min(error, 1023 - error) < 0.05
    assert abs(trk.signed32(out.carr_freq) * rate_hz / 2**32 - f_start) < 0.01


def test_handoff_point_of_a_segmented_window():
    # the BOC search's jobs: N = 8,192 and S = 4, so the 4,092-chip period holds 16,384 points
    rate_hz = trksig.TICK_HZ / 5
    length = 4092
    ordinary = lpa.JobFields(start_tick=10_004, rate=1, carr_freq=trk.hz_to_word(-375.0, rate_hz) & 0xFFFFFFFF,
                             carr_rate=0, point_rate=1 << 28, chip_rate=length * 2**28 // 16384, gen_len=length - 1)
    segmented = dataclass_replace(ordinary, segment=1, segments=4, log2n=13)
    carrier = trk.hz_to_word(-390.0, rate_hz) & 0xFFFFFFFF
    ref_tick = 10_004 + 5 * 16368 * 3
    t_start = lpa.start_tick(ref_tick + 200_000, 1000)

    def words(job, point):
        out = lpa.handoff(job, ref_tick, point, carrier, t_start, 0x2A8E4C)
        assert out.result == lpa.TAKEN
        return out

    def chips(out):
        return out.chip + out.code_phase / 2**32

    # ordinary job: WIN_START selects a window of the frame and leaves the point alone
    assert words(dataclass_replace(ordinary, win_start=2048, log2n=13), 700) == words(ordinary, 700)

    # first-half window: the window index is the point
    first = words(dataclass_replace(segmented, win_start=0), 700)
    assert first == words(ordinary, 700)

    # second-half window: 8,192 points, that is 2,046 chips, further on
    second = words(dataclass_replace(segmented, win_start=8192), 700)
    assert second == words(ordinary, 8892)
    assert (chips(first) - chips(second)) % length == pytest.approx(2046.0, abs=1e-6)

    # last segment's window wraps the period
    last = dataclass_replace(segmented, win_start=12288)
    assert words(last, 5000) == words(ordinary, 904)
    assert words(last, 4095) == words(ordinary, 16383)
    assert words(last, 4096) == words(ordinary, 0)


def loop_setup(seed, cn0, freq_error, data=None, cut_tick=None, samples=400_000, dump_ms=1):
    rng = np.random.default_rng(seed)
    signal = trksig.l1ca(11, cn0_dbhz=cn0, doppler=-1700.0, drift=5.0, code_phase=rng.uniform(0, 1023),
                         carrier_phase=rng.random(), data=data, cut_tick=cut_tick)
    stream = trksig.stream_samples([signal], trksig.RATE_2M, 0, 10 * samples, rng, sigma=30.0)
    start = trk.start_for(signal, 2009, RATE_2M_HZ)
    start.carr_freq = trk.hz_to_word(signal.doppler_at(2009) + freq_error, RATE_2M_HZ) & 0xFFFFFFFF
    config = trk.ChannelConfig(fields=cgen.ca_fields(11), dump_ms=dump_ms, epoch_steps=1023, spacing_el=128,
                               spacing_v=256)
    assist = lpa.LoopAssist()
    ck1, ck2, ckf, cg = trkloop.carrier_coefficients(RATE_2M_HZ, 1e-3, pll_bn=15.0, fll_bn=10.0)
    dk1, dk2, dg = trkloop.code_coefficients(RATE_2M_HZ, 1e-3, dll_bn=1.0)
    assist.coefficients[0] = lpa.Coefficients(ck1=ck1, ck2=ck2, ckf=ckf, cg=cg, dk1=dk1, dk2=dk2, dg=dg)
    return signal, trk.Channel(config, start), stream, assist


def test_pull_in_lock_and_cn0():
    """From a 60 Hz hand-off error at 45 dB-Hz: phase lock, frequency within 2 Hz, C/N0 within 2 dB."""
    signal, channel, stream, assist = loop_setup(21, 45.0, 60.0, samples=600_000)
    dumps, outcomes = trkloop.close_loop(channel, stream, assist)
    locked = [k for k, o in enumerate(outcomes) if "lock" in o.events]
    assert locked and locked[0] < 250, f"phase lock after {locked[:1]} dumps"
    last = dumps[-1]
    hz = trk.signed32(last.carr_freq) * RATE_2M_HZ / 2**32
    assert abs(hz - signal.doppler_at(last.tick)) < 2.0
    assert abs(assist.state[0].cn0 / 256 - 45.0) < 2.0
    assert assist.state[0].plock and assist.state[0].clock


def test_loss_of_lock_on_signal_cut():
    signal, channel, stream, assist = loop_setup(22, 48.0, 20.0, cut_tick=10 * 450_000, samples=600_000)
    dumps, outcomes = trkloop.close_loop(channel, stream, assist)
    events = [(dumps[k].tick, e) for k, o in enumerate(outcomes) for e in o.events]
    lock = [t for t, e in events if e == "lock"]
    loss = [t for t, e in events if e == "loss"]
    cut = 10 * 450_000
    assert lock and lock[0] < cut
    assert loss and cut < loss[0] < cut + 10 * 2046 * 60, f"loss events {loss}"


def test_bit_sync_lands_on_data_edges():
    """The decision names the true bit edge, and the dumps the channel then aligns begin on it."""
    data = np.tile([0, 1, 1, 0, 1, 0, 0, 1, 1, 1, 0, 0, 1, 0, 1, 1], 4)
    signal, channel, stream, assist = loop_setup(23, 48.0, 10.0, data=data, samples=700_000)
    dumps, outcomes = trkloop.close_loop(channel, stream, assist)
    first_period = math.floor(signal.code_chips([dumps[0].first_tick])[0] / 1023)
    decisions = [o.bitsync for o in outcomes if o.bitsync is not None]
    # the first dump begins on epoch 1 of the channel's numbering
    edge = (1 - first_period) % 20
    assert decisions == [edge], f"decision {decisions}, true edge {edge}"
    aligned = [d for d in dumps if d.flags & 2]
    assert aligned
    starts = {math.floor(signal.code_chips([d.first_tick])[0] / 1023) % 20 for d in aligned}
    assert starts == {0}, f"aligned dumps begin at code periods {starts} modulo 20"


def bus_dump(ch, epoch, p_i, p_q=0, gen=1, flags=0, lost=False):
    return trkloop.BusDump(ch=ch, gen=gen, ms=1, flags=flags, e_i=2000, e_q=0, p_i=p_i, p_q=p_q, l_i=2000, l_q=0,
                           carr_freq=0, code_freq=0, epoch=epoch, lost=lost)


def test_bit_sync_takes_the_epoch_from_the_dump():
    """Sign changes count in the bin of the dump's own epoch, whatever dumps went missing before it."""
    assist = lpa.LoopAssist(lpa.Settings(bs_min=3))
    sign = 1
    # dumps start on epochs 1 to 60, with gaps in the numbering where dumps never arrived
    epochs = [e for e in range(1, 61) if e not in (9, 10, 11, 30)]
    decisions = []
    for epoch in epochs:
        if epoch % 20 == 7:
            sign = -sign
        out = assist.handle(bus_dump(0, epoch % 20, sign * 5000), 1)
        decisions += [out.bitsync] if out.bitsync is not None else []
    assert decisions == [7]
    assert assist.state[0].bins[7] == 3 and assist.state[0].total == 3


def test_lost_mark_clears_the_previous_prompt():
    """A dump marked lost has no FLL error and does not count for bit sync, but updates the loops."""
    assist = lpa.LoopAssist()
    assist.coefficients[4] = lpa.Coefficients(ck1=21000, ck2=420, ckf=20000, cg=10, dk1=800, dg=8)
    assist.handle(bus_dump(4, 1, 5000, 800), 1)
    lost = assist.handle(bus_dump(4, 5, -5000, 1500, lost=True), 1)
    assert lost.e_f == 0 and lost.update is not None and lost.bitsync is None
    assert assist.state[4].total == 0
    after = assist.handle(bus_dump(4, 6, 5000, -300), 1)
    assert after.e_f != 0 and assist.state[4].total == 1 and assist.state[4].bins[6] == 1


def test_queue_drop_marks_the_next_dump_of_the_channel():
    queue = lpa.DumpQueue()
    queue.hold = True
    kept = [queue.push(bus_dump(k % 3, 1, 1000)) for k in range(lpa.QUEUE_DEPTH)]
    assert all(kept) and queue.take() is None
    assert not queue.push(bus_dump(1, 2, 1000)) and not queue.push(bus_dump(1, 3, 1000))
    assert queue.dropped == 2 and queue.lost == [False, True] + [False] * 22
    queue.hold = False
    taken = [queue.take() for _ in range(lpa.QUEUE_DEPTH)]
    assert not any(d.lost for d in taken)
    later = [bus_dump(ch, 4, 1000) for ch in (0, 1, 1)]
    assert all(queue.push(d) for d in later)
    assert [d.lost for d in later] == [False, True, False] and queue.lost[1] is False


def test_queue_drop_carries_the_jump_flag():
    """A dropped JUMP dump moves its flag to the channel's next queued dump, past a dropped dump without it."""
    queue = lpa.DumpQueue()
    for k in range(lpa.QUEUE_DEPTH):
        assert queue.push(bus_dump(k % 3, 1, 1000))
    assert not queue.push(bus_dump(2, 2, 1000, flags=lpa.JUMP_FLAG))
    assert not queue.push(bus_dump(2, 3, 1000))
    assert queue.jump == [False, False, True] + [False] * 21
    for _ in range(lpa.QUEUE_DEPTH):
        queue.take()
    later = [bus_dump(ch, 4, 1000) for ch in (0, 2, 2)]
    assert all(queue.push(d) for d in later)
    entries = [queue.take() for _ in later]
    assert [bool(e.flags & lpa.JUMP_FLAG) for e in entries] == [False, True, False]
    assert [e.lost for e in entries] == [False, True, False]
    assert not any(d.flags & lpa.JUMP_FLAG for d in later), "the dump sent was changed"
    assert queue.jump[2] is False


def test_stale_dump_changes_nothing():
    assist = lpa.LoopAssist(lpa.Settings(bs_min=1))
    assist.handle(bus_dump(2, 1, 4000), 1)
    before = dataclass_replace(assist.state[2])
    out = assist.handle(bus_dump(2, 2, -4000, gen=1), 2)
    assert out.stale and assist.state[2] == before and assist.counts["stale"] == 1

"""Tick order modulo 2^48 (doc/interface.rst, Tick order): the order itself, the 9-modulo-10 grid,
snapshot windows, the time base and hand-off start, and a tracking run and a closed loop across the
wrap, each equal to the same run away from the wrap with its ticks moved by the same distance."""
import numpy as np
import pytest

from mgn_model import cgen, codes, fe, lpa, snap, tickorder, trk, trkloop, trksig

M = 2**48


def test_order_is_the_sign_of_the_difference():
    assert tickorder.at_or_after(5, M - 5) and not tickorder.at_or_after(M - 5, 5)
    assert tickorder.at_or_after(7, 7) and not tickorder.after(7, 7) and tickorder.before(M - 1, 0)
    assert tickorder.diff(3, M - 4) == 7 and tickorder.diff(M - 4, 3) == -7
    # the order holds while the two lie less than 2^47 ticks apart
    assert tickorder.at_or_after(2**47 - 1, 0) and not tickorder.at_or_after(2**47, 0)
    ticks = np.array([M - 2, M - 1, 0, 1], dtype=np.int64)
    assert tickorder.at_or_after(ticks, M - 1).tolist() == [False, True, True, True]
    assert sorted([3, M - 9, 0, M - 1], key=tickorder.order_key(M - 10)) == [M - 9, M - 1, 0, 3]


def test_grid_rounding_and_steps_cross_the_wrap():
    # 2^48 is 6 modulo 10, so 2^48 - 7 is the last tick of the grid before the wrap and 9 the first after
    assert (M - 7) % 10 == 9
    assert [tickorder.grid_round(M - k) for k in range(1, 8)] == [9] * 6 + [M - 7]
    assert tickorder.grid_round(1234) == 1239 and tickorder.grid_round(1239) == 1239
    assert tickorder.grid_add(M - 7, 10) == 9 and tickorder.grid_add(M - 17, 10) == M - 7
    assert lpa.epoch_ticks(M - 100, 4, 5) == [M - 97, M - 57, M - 17, 29, 69]
    assert all(t % 10 == 9 for t in lpa.epoch_ticks(M - 3_000, 7, 20))
    assert lpa.start_tick(M - 1_000, 998) == 9 and lpa.start_tick(M - 1_000, 990) == M - 7


def test_snapshot_window_start_across_the_wrap():
    # 20.46 Msps session from 2^48 - 100: a window after the wrap, one before the session
    assert snap.window_start(50, M - 100, 2) == 150
    assert snap.window_start(M - 101, M - 100, 2) is None
    # 4.092 Msps session that holds 2^48 - 2 and then, in the block's numbering, 3
    t0 = M - 2 - 5 * 1000
    assert snap.window_start(M - 1, t0, 1) == 1001
    assert tickorder.wrap(t0 + 5 * 1001) == 3
    assert snap.window_start(t0 - 4, t0, 1) == 0 and snap.window_start(t0 - 5, t0, 1) is None


def test_front_end_ticks_wrap():
    ports = np.zeros(40, dtype=np.int64)
    out = fe.run_stream(ports, ports, np.ones(40, dtype=np.int64), np.ones(40, dtype=bool), fe.RATE_20M,
                        first_tick=M - 20)
    assert out.tick.tolist() == [tickorder.wrap(M - 20 + k) for k in range(40)]


def channel_setup(rng):
    fields = cgen.test127_fields()
    config = trk.ChannelConfig(fields=fields, dump_ms=2, spacing_el=77, spacing_v=300)
    start = trk.Start(tick=37, chip=1, code_phase=0xF0000000, carr_phase=int(rng.integers(0, 2**32)),
                      carr_freq=trk.hz_to_word(2345.0, trksig.TICK_HZ) & 0xFFFFFFFF, code_freq=int(0.85 * 2**32))
    signal = trksig.short_code(codes.test127(), chip_rate=0.85 * trksig.TICK_HZ, cn0_dbhz=60.0, doppler=2300.0,
                               code_phase=1.5)
    stream = trksig.stream_samples([signal], trksig.RATE_20M, 0, 6000, rng)
    return config, start, stream


def moved(stream, shift):
    return trksig.StreamSamples(tick=tickorder.wrap(stream.tick + shift), i=stream.i, q=stream.q, gap=stream.gap)


@pytest.mark.parametrize("shift", [M - 3000, M - 37, M - 6000 + 1])
def test_tracking_run_across_the_wrap_equals_the_run_away_from_it(shift):
    rng = np.random.default_rng(11)
    config, start, stream = channel_setup(rng)
    changes = [(1500, (start.carr_freq + 99999) & 0xFFFFFFFF, int(0.6 * 2**32)), (3001, start.carr_freq,
                                                                                   int(0.97 * 2**32))]
    epochs = [1039, 2999, 4019]
    plain = trk.Channel(config, start, freq_changes=changes, stop_tick=5200, bitsync=[(3200, 2)],
                        gens=[(0, 1), (2500, 2)]).run(stream, epochs)
    w = tickorder.wrap

    def at(tick):
        return w(tick + shift)

    start_moved = trk.Start(**{**start.__dict__, "tick": at(start.tick)})
    across = trk.Channel(config, start_moved, freq_changes=[(at(t), c, k) for t, c, k in changes],
                         stop_tick=at(5200), bitsync=[(at(3200), 2)],
                         gens=[(start_moved.tick, 1), (at(2500), 2)]).run(moved(stream, shift), [at(t) for t in epochs])
    assert len(plain.dumps) >= 10 and len(across.dumps) == len(plain.dumps)
    for a, b in zip(plain.dumps, across.dumps):
        assert (a.sums, a.ms, a.flags, a.epoch, a.gen) == (b.sums, b.ms, b.flags, b.epoch, b.gen)
        assert at(a.tick) == b.tick
    assert {at(t): v for t, v in plain.latches.items()} == across.latches
    assert [at(int(t)) for t in plain.sample_ticks] == across.sample_ticks.tolist()


def test_closed_loop_across_the_wrap():
    rng = np.random.default_rng(12)
    config, start, stream = channel_setup(rng)
    shift = M - 2500
    results = []
    for offset in (0, shift):
        s = trk.Start(**{**start.__dict__, "tick": tickorder.wrap(start.tick + offset)})
        assist = lpa.LoopAssist()
        assist.coefficients[0] = lpa.Coefficients(ck1=900, ck2=30, ckf=0, cg=4, dk1=200, dk2=0, dg=4)
        channel = trk.Channel(config, s)
        dumps, outcomes = trkloop.close_loop(channel, moved(stream, offset), assist)
        results.append((dumps, [o.update for o in outcomes], channel.freq_changes))
    (d0, u0, f0), (d1, u1, f1) = results
    assert len(d0) >= 10 and [d.sums for d in d0] == [d.sums for d in d1] and u0 == u1
    assert [(tickorder.wrap(t + shift), c, k) for t, c, k in f0] == f1

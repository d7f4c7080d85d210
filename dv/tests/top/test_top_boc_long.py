"""The longer BOC tracking tests: a main-peak channel through 20 windows and the 4 and 10 ms symbol dumps
(make test-top-boc-long, by hand)."""
import math

import cocotb
import numpy as np

import cn0_symbol
from mgn_watchdog import watchdog
from mgn_model import lpa, trksig
from test_top_boc import (CH_STATUS, SPM_STATUS, BocChannel, check_chain, check_events, follow_jumps, seed,
                          set_monitor, tracking_top)
from test_top_trk import loop_coefficients
from top_trk import RATE_HZ, TrackingTop


@cocotb.test()
@watchdog(1_600_000)
async def main_peak_no_jump(tb):
    """A channel on the main peak through 20 windows of 16 dumps at 51 dB-Hz, which gives a window the signal
    energy of the recommended window (100 dumps of 4 ms) at 25 dB-Hz: no event, no jump, and the monitor model
    agrees on every window."""
    top = await tracking_top(tb)
    rng = np.random.default_rng(seed() * 11 + 2)
    bench = BocChannel(top, rng, channel=7, cn0=51.0)
    assist = lpa.LoopAssist()
    coefficients = loop_coefficients(top.rates[0], 0.2, length=255)
    assist.coefficients[7] = coefficients
    await top.set_coefficients(7, coefficients)
    await set_monitor(top, 7, assist, window=16, margin=64)
    await bench.load()
    samples = 20 * 16 * 1275 + 6_000
    await top.play([bench.signal], [], samples, rng)
    await bench.start(2_000)
    await follow_jumps(top, bench, top.t0 + samples - 2_000)

    _, events = check_chain(top, bench, assist)
    status = await top.lpa_read(SPM_STATUS + 4 * 7)
    check_events(top, bench, events, status)
    assert len(bench.watched.dumps) >= 20 * 16, f"only {len(bench.watched.dumps)} dumps"
    assert not events, f"the monitor model raised {len(events)} events"
    assert status == 0 and not bench.watched.jumps, f"SPM_STATUS {status:#x}, jumps {bench.watched.jumps}"
    top.env.log.info(f"{len(bench.watched.dumps)} dumps without an event, the model agrees")



@cocotb.test()
@watchdog(3_600_000)
async def symbol_dumps_4_and_10_ms(tb):
    """Channels whose code period is one symbol: 4 ms (EPOCH_MS 4) and 10 ms (EPOCH_MS 10) dumps, one code
    period each, every dump aligned and equal to the model, BITSYNC set from the first dump with BS_MS 0,
    and the C/N0 of the 4-dump windows equal to the model. Their mean is judged against the C/N0 at the
    correlators, which the model gives for these signals, and the model's windows of 32 dumps against the
    loop-assist document's limit."""
    top = TrackingTop(tb)
    await top.start(rate_a=trksig.RATE_2M, rate_b=trksig.RATE_20M)
    rng = np.random.default_rng(seed() * 11 + 6)
    rate_hz = RATE_HZ[trksig.RATE_2M]
    await top.lpa_write("LOCK_CFG", 0x00080203)
    settings = lpa.Settings(cn_log2w=2)
    assist = lpa.LoopAssist(settings)
    benches = []
    for channel, ms in ((2, 4), (3, 10)):
        bench = BocChannel(top, rng, channel=channel, boc_k=0, length=255,
                           steps=255 / (ms * 1e-3 * rate_hz), cn0=45.0, epoch_ms=ms)
        bench.signal.doppler = float(rng.uniform(-500, 500))
        await bench.load()
        benches.append(bench)
    await top.lpa_write("OVERRIDE", (1 << 2) | (1 << 3))
    assist.override = (1 << 2) | (1 << 3)
    for bench in benches:
        # the OVERRIDE write and the start each bump the generation
        bench.watched.gen = 2
    samples = int(0.055 * 20.46e6)
    await top.play([b.signal for b in benches], [], samples, rng)
    for bench in benches:
        await bench.start(1_000)
    await top.follow([2, 3], top.t0 + samples - 2_000, loops=False)

    readings = []
    for bench, ms in zip(benches, (4, 10)):
        w = bench.watched
        expected, _ = bench.model_dumps()
        top.check_problems(top.compare_dumps(w, expected))
        assert len(w.dumps) >= 40 // ms, f"channel {w.channel}: {len(w.dumps)} dumps"
        assert all(d.ms == 1 and d.flags & 2 for d in w.dumps), "a symbol dump without one epoch and the aligned flag"
        windows = []
        for k, dump in enumerate(w.dumps):
            before = assist.state[w.channel].cn_count
            assist.handle(bench.bus(dump, expected[k]), w.gen)
            if before == settings.window - 1:
                windows.append(assist.state[w.channel].cn0 / 256)
        st = assist.state[w.channel]
        status = await top.lpa_read(CH_STATUS + 4 * w.channel)
        assert status & 4 and (status >> 4 & 0x1F) == 0, f"channel {w.channel}: CH_STATUS {status:#x}"
        assert status >> 16 == st.cn0, f"channel {w.channel}: CN0 {status >> 16:#x}, model {st.cn0:#x}"
        top.env.log.info(f"channel {w.channel}: {len(w.dumps)} dumps of {ms} ms equal the model, C/N0 windows "
                         f"{[round(x, 2) for x in windows]} dB-Hz")
        readings.append((bench, ms, windows))

    # C/N0 at the correlators
    # Both channels are checked before the C/N0 is judged. The reference comes from model runs of the same
    # signals with fresh noise, because the two 255-chip codes cross-correlate at about the noise level and the
    # channels start on the code before the decimation filter's delay, so the correlators see well under 45 dB-Hz.
    signals = [b.signal for b in benches]
    problems = []
    for bench, ms, windows in readings:
        channel = bench.watched.channel
        reference = cn0_symbol.reference(signals, channel, ms, bench.watched.config, bench.signal, seed=seed())
        correlators = reference["correlators"]
        long_mean = float(np.mean(reference["long"]))
        mean = float(np.mean(windows)) if windows else math.nan
        expected = correlators + cn0_symbol.window_bias_db(4)
        limit = 3.0 * cn0_symbol.window_spread_db(4) / math.sqrt(max(len(windows), 1))
        top.env.log.info(f"channel {channel}: C/N0 at the correlators {correlators:.2f} dB-Hz, 4-dump windows "
                         f"{mean:.2f} (expected {expected:.2f} ± {limit:.2f}, {mean - 45.0:+.2f} from the signal's "
                         f"45 dB-Hz), model windows of 32 dumps {long_mean:.2f} over {len(reference['long'])}")
        if not windows or abs(mean - expected) > limit:
            problems.append(f"channel {channel}: C/N0 windows {windows} dB-Hz, expected {expected:.2f} ± {limit:.2f}")
        if not reference["long"] or abs(long_mean - correlators) > 1.0:
            problems.append(f"channel {channel}: model windows of 32 dumps {long_mean:.2f} dB-Hz for "
                            f"{correlators:.2f} at the correlators")
    assert not problems, "; ".join(problems)
    events = await top.lpa_read("BITSYNC_EVT")
    assert events & 0xC == 0xC, f"BITSYNC_EVT {events:#x}"

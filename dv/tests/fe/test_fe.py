"""mgn_fe tests, expected values from fe_ref.py and notch_ref.py."""
import math

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from mgn_watchdog import watchdog
import fe_ref
import notch_ref
from fe_env import (CORE_PERIOD_PS, CTRL, DC_CTRL, DC_I, DROP_COUNT, GAP_COUNT, HIST_FILL, HIST_I, HIST_Q, HIST_WIN, IF_FREQ,
                    MISS_COUNT, OVF_COUNT, STATUS, STATUS_GAP, STATUS_HIST, STATUS_OVF, STREAM_BASE,
                    TICK_HI, TICK_LO, FeEnv, Sample, compare, counter_samples, ctrl_word,
                    entries_from, first_tick_of, random_samples, seeded)

RATE_NAMES = {fe_ref.RATE_2M: "2.046", fe_ref.RATE_4M: "4.092", fe_ref.RATE_20M: "20.46"}
PHASE = {fe_ref.RATE_2M: (10, 9), fe_ref.RATE_4M: (5, 4)}


def mixed_samples(rng, count):
    """Random codes and modes, then a stretch of full-scale input to drive the outputs into saturation."""
    samples = random_samples(rng, count // 2)
    samples += [Sample(1, 7, 8, 3) for _ in range(count // 4)]
    samples += random_samples(rng, count - len(samples))
    return samples


async def rate_case(dut, rates, salt):
    rng = seeded(salt)
    env = FeEnv(dut)
    await env.start()
    settings = {}
    for stream in ("a", "b"):
        rate = rates[stream]
        freq = rng.randrange(1 << 32) if rate == fe_ref.RATE_20M else rng.choice(
            [0, rng.randrange(1 << 25), (1 << 32) - rng.randrange(1 << 25)])
        dc_shift = rng.choice([0, 3, 6])
        settings[stream] = (rate, freq, dc_shift)
        await env.configure(stream, rate, freq, dc_shift)

    count = 1500 if fe_ref.RATE_2M in rates.values() else 500
    samples = {stream: mixed_samples(rng, count) for stream in ("a", "b")}
    env.queue(samples["a"], samples["b"])
    await env.wait_fed()

    # the stream at 20.46 Msps gives the tick of the first sample
    reference = "b" if rates["b"] == fe_ref.RATE_20M else "a"
    first_tick = first_tick_of(env.outputs[reference])
    for stream in ("a", "b"):
        rate, freq, dc_shift = settings[stream]
        model = fe_ref.StreamModel(rate, freq, dc_shift)
        expected = model.run(entries_from(samples[stream], first_tick))
        compare(f"stream {stream} at {RATE_NAMES[rate]} Msps", env.outputs[stream], expected)
        if rate in PHASE:
            ratio, phase = PHASE[rate]
            assert all(out.tick % ratio == phase for out in env.outputs[stream])
        dut._log.info("stream %s at %s Msps: %d outputs match, %d saturated", stream, RATE_NAMES[rate],
                      len(expected), sum(abs(o.i) >= 127 or abs(o.q) >= 127 for o in expected))


@cocotb.test()
@watchdog(20_000, clock="clk_fe")
async def rate_a_2m(dut):
    """Stream A at 2.046 Msps, B at 20.46 Msps, every mode mixed per sample, against the model."""
    await rate_case(dut, {"a": fe_ref.RATE_2M, "b": fe_ref.RATE_20M}, 1)


@cocotb.test()
@watchdog(20_000, clock="clk_fe")
async def rate_a_4m(dut):
    """Stream A at 4.092 Msps, B at 20.46 Msps."""
    await rate_case(dut, {"a": fe_ref.RATE_4M, "b": fe_ref.RATE_20M}, 2)


@cocotb.test()
@watchdog(20_000, clock="clk_fe")
async def rate_b_2m(dut):
    """Stream B at 2.046 Msps, A at 20.46 Msps."""
    await rate_case(dut, {"a": fe_ref.RATE_20M, "b": fe_ref.RATE_2M}, 3)


@cocotb.test()
@watchdog(20_000, clock="clk_fe")
async def rate_b_4m(dut):
    """Stream B at 4.092 Msps, A at 20.46 Msps."""
    await rate_case(dut, {"a": fe_ref.RATE_20M, "b": fe_ref.RATE_4M}, 4)


# helpers for runs that are cut by gaps

def counter_lookup():
    """Output (i, q) of the stream B counter pattern at 20.46 Msps, IF 0, DC off, by pattern index."""
    table = {}
    for index in range(256):
        sample = counter_samples(index, 1)[0]
        model = fe_ref.StreamModel(fe_ref.RATE_20M)
        out = model.step(fe_ref.Entry(0, 1, sample.raw_i, sample.raw_q, sample.mode))
        table[(out.i, out.q)] = index
    assert len(table) == 256, "the counter pattern does not give distinct outputs"
    return table


def counter_indices(outputs, first_index):
    """Input index of every counter-pattern output, unwrapped from the 8-bit pattern."""
    table = counter_lookup()
    indices = []
    previous = first_index - 1
    for out in outputs:
        pattern = table[(out.i, out.q)]
        step = (pattern - previous) % 256
        assert step != 0, f"output at tick {out.tick} repeats input {previous}"
        previous += step
        indices.append(previous)
    return indices


def split_runs(outputs):
    runs = []
    for out in outputs:
        if out.gap or not runs:
            runs.append([])
        runs[-1].append(out)
    return runs


async def pulse_reset(env, signal, clock, low_cycles):
    await Timer(env_offset_ps(), unit="ps")
    signal.value = 0
    for _ in range(low_cycles):
        await RisingEdge(clock)
    await Timer(100, unit="ps")
    signal.value = 1


def env_offset_ps():
    return 4321


# histograms

@cocotb.test()
@watchdog(20_000, clock="clk_fe")
async def histograms(dut):
    """Complete windows only, held until released, valid-low entries not counted, disabled stream counted."""
    rng = seeded(10)
    env = FeEnv(dut)
    await env.start()
    await env.write(STREAM_BASE["a"] + CTRL, ctrl_word(0, fe_ref.RATE_2M))
    await env.write(STREAM_BASE["a"] + HIST_WIN, 300)
    await env.write(STREAM_BASE["b"] + HIST_WIN, 250)

    def with_holes(samples):
        for sample in samples:
            if rng.random() < 0.05:
                sample.valid = 0
        return samples

    samples_a = with_holes(random_samples(rng, 1400))
    samples_b = random_samples(rng, 1400)
    valid_a = [s for s in samples_a if s.valid]

    async def read_bins(stream):
        base = STREAM_BASE[stream]
        bins_i = [await env.read(base + HIST_I + 4 * k) for k in range(16)]
        bins_q = [await env.read(base + HIST_Q + 4 * k) for k in range(16)]
        return bins_i, bins_q

    def expected(samples):
        return fe_ref.histogram(entries_from(samples, 0))

    # first windows
    env.queue(samples_a[:500], samples_b[:500])
    await env.wait_fed()
    status = await env.read(STATUS)
    assert status & STATUS_HIST["a"] and status & STATUS_HIST["b"], f"STATUS {status:#x}"
    assert env.events["hist"] == 2, f"{env.events['hist']} histogram events"
    first_a = expected(valid_a[:300])
    assert await read_bins("a") == first_a, "stream A first window"
    assert await read_bins("b") == expected(samples_b[:250]), "stream B first window"

    # windows that complete while held are dropped
    env.queue(samples_a[500:1000], samples_b[500:1000])
    await env.wait_fed()
    assert await read_bins("a") == first_a, "stream A read-out changed while held"
    assert env.events["hist"] == 2

    # release both, the next completed windows are copied
    await env.write(STATUS, STATUS_HIST["a"] | STATUS_HIST["b"])
    assert (await env.read(STATUS)) & (STATUS_HIST["a"] | STATUS_HIST["b"]) == 0
    env.queue(samples_a[1000:], samples_b[1000:])
    await env.wait_fed()
    valid_before = sum(s.valid for s in samples_a[:1000])
    window_end = (valid_before // 300 + 1) * 300
    assert window_end <= len(valid_a)
    assert await read_bins("a") == expected(valid_a[window_end - 300:window_end]), "stream A after release"
    start_b = (1000 // 250) * 250
    assert await read_bins("b") == expected(samples_b[start_b:start_b + 250]), "stream B after release"
    assert env.events["hist"] == 4
    assert not env.outputs["a"], "disabled stream A produced output"


# gaps

def check_tap_gaps(env, stream, ticks):
    """The gap flags on the notch input fall exactly on the given ticks."""
    got = env.tap_gap_ticks[stream]
    assert got == ticks, f"stream {stream}: tap gap flags at ticks {got[:8]}, expected {ticks[:8]}"


def check_tap_flushes(env, stream, ticks):
    """The flush flags on the notch input fall exactly on the given ticks."""
    got = env.tap_flush_ticks[stream]
    assert got == ticks, f"stream {stream}: tap flush flags at ticks {got[:8]}, expected {ticks[:8]}"


def check_tap_flags(env, stream, expected):
    """The gap and flush flags on the notch input fall on the ticks of the model's flagged outputs."""
    check_tap_gaps(env, stream, [out.tick for out in expected if out.gap])
    check_tap_flushes(env, stream, [out.tick for out in expected if out.flush])


async def gap_case(dut, salt, rate_a, count, dc_shift=0):
    """Stream A at rate_a with a random IF on random samples, stream B at 20.46 Msps on a counter.
    Returns the generator, the bench, the IF word written and the samples of both streams, not yet queued."""
    rng = seeded(salt)
    env = FeEnv(dut)
    await env.start()
    freq_a = rng.randrange(1 << 32)
    await env.configure("a", rate_a, freq=freq_a, dc_shift=dc_shift)
    await env.configure("b", fe_ref.RATE_20M)
    return rng, env, freq_a, random_samples(rng, count), counter_samples(0, count)

@cocotb.test()
@watchdog(20_000, clock="clk_fe")
async def gap_missing_sample(dut):
    """Valid low for one or more cycles restarts stream A, flags its next sample and counts the misses."""
    rng, env, freq_a, samples_a, samples_b = await gap_case(dut, 20, fe_ref.RATE_4M, 1200, dc_shift=4)
    for position in rng.sample(range(50, 1150), 10):
        samples_a[position].valid = 0
    for position in range(600, 607):
        samples_a[position].valid = 0
    missing = sum(1 - s.valid for s in samples_a)
    env.queue(samples_a, samples_b)
    await env.wait_fed(20)

    first_tick = first_tick_of(env.outputs["b"])
    expected_b = fe_ref.StreamModel(fe_ref.RATE_20M).run(entries_from(samples_b, first_tick))
    compare("stream B", env.outputs["b"], expected_b)
    model = fe_ref.StreamModel(fe_ref.RATE_4M, freq_a, 4)
    expected = model.run(entries_from(samples_a, first_tick))
    compare("stream A", env.outputs["a"], expected)
    gaps = sum(out.gap for out in expected)
    assert gaps >= 10, f"only {gaps} gap flags"
    check_tap_gaps(env, "a", [out.tick for out in expected if out.gap])
    check_tap_gaps(env, "b", [out.tick for out in expected_b if out.gap])
    # only the first run follows a reset and settings writes, the holes flush nothing
    check_tap_flushes(env, "a", [expected[0].tick])
    check_tap_flushes(env, "b", [expected_b[0].tick])
    assert [out.tick for out in expected if out.flush] == [expected[0].tick]

    # freeze the entry stream so that both miss counts are read at the same tick
    # (the read side of the FIFO stops a few core cycles after the reset)
    dut.fe_rst_n.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk_core)
    miss_a = await env.read(STREAM_BASE["a"] + MISS_COUNT)
    miss_b = await env.read(STREAM_BASE["b"] + MISS_COUNT)
    assert miss_a - miss_b == missing, f"MISS_COUNT A {miss_a}, B {miss_b}, {missing} samples missing"
    assert await env.read(STREAM_BASE["a"] + GAP_COUNT) == gaps
    assert env.events["gap_a"] == gaps and env.events["gap_b"] == 1
    status = await env.read(STATUS)
    assert status & STATUS_GAP["a"] and status & STATUS_GAP["b"], f"STATUS {status:#x}"
    await env.write(STATUS, STATUS_GAP["a"] | STATUS_GAP["b"])
    assert (await env.read(STATUS)) & 3 == 0, "GAP bits did not clear"


@cocotb.test()
@watchdog(20_000, clock="clk_fe")
async def gap_fe_reset(dut):
    """A front-end reset alone mid-stream: the tick stands still, both streams restart with a gap flag."""
    _, env, freq_a, samples_a, samples_b = await gap_case(dut, 30, fe_ref.RATE_2M, 2000)
    env.queue(samples_a, samples_b)
    for _ in range(700):
        await FallingEdge(dut.clk_fe)
    await pulse_reset(env, dut.fe_rst_n, dut.clk_fe, 25)

    # the core side was never reset, so a register access right away must work
    await FallingEdge(dut.clk_core)
    assert await env.read(STREAM_BASE["a"] + CTRL) == ctrl_word(1, fe_ref.RATE_2M)
    await env.wait_fed(20)

    runs_b = split_runs(env.outputs["b"])
    assert len(runs_b) == 2, f"stream B has {len(runs_b)} runs"
    indices = counter_indices(env.outputs["b"], 0)
    before = len(runs_b[0])
    first_after = indices[before]
    assert indices[:before] == list(range(before)), "stream B lost a sample before the reset"
    assert runs_b[1][0].tick == runs_b[0][-1].tick + 1, "the tick moved during the front-end reset"
    assert indices[before:] == list(range(first_after, first_after + len(runs_b[1]))), "stream B lost a sample after the reset"
    tick_offset = runs_b[0][0].tick

    # stream A is modelled over the same entries, with the break where the reset fell
    entries = entries_from(samples_a[:before], tick_offset)
    after = entries_from(samples_a[first_after:first_after + len(runs_b[1])], tick_offset + before)
    after[0].flush_before = True
    model = fe_ref.StreamModel(fe_ref.RATE_2M, freq_a)
    expected = model.run(entries + after)
    compare("stream A", env.outputs["a"], expected)
    assert [out.gap for out in env.outputs["a"]].count(1) == 2
    check_tap_flags(env, "a", expected)
    check_tap_gaps(env, "b", [runs_b[0][0].tick, runs_b[1][0].tick])
    check_tap_flushes(env, "b", [runs_b[0][0].tick, runs_b[1][0].tick])
    assert len(env.tap_flush_ticks["a"]) == 2
    assert env.events["gap_a"] == 2 and env.events["gap_b"] == 2


@cocotb.test()
@watchdog(20_000, clock="clk_fe")
async def gap_fe_reset_off_core_edge(dut):
    """Front-end resets alone, each a few ns after a clk_core edge while entries flow: the tick goes on from
    the last entry every time, and the 2.046 Msps stream stays on ticks that are 9 modulo 10."""
    _, env, _, samples_a, samples_b = await gap_case(dut, 50, fe_ref.RATE_2M, 2400)
    env.queue(samples_a, samples_b)
    offsets_ps = [700, 2900, 6100, 9400, 13300, 15800]
    for offset in offsets_ps:
        for _ in range(300):
            await FallingEdge(dut.clk_fe)
        await RisingEdge(dut.clk_core)
        await Timer(offset, unit="ps")
        dut.fe_rst_n.value = 0
        for _ in range(6):
            await RisingEdge(dut.clk_fe)
        await Timer(100, unit="ps")
        dut.fe_rst_n.value = 1
    await env.wait_fed(20)

    # stream B shows every entry, so its ticks run on without a hole across every reset
    runs_b = split_runs(env.outputs["b"])
    assert len(runs_b) == len(offsets_ps) + 1, f"stream B has {len(runs_b)} runs"
    for earlier, later in zip(runs_b, runs_b[1:]):
        assert later[0].tick == earlier[-1].tick + 1, \
            f"tick {later[0].tick} after a front-end reset, last entry before it {earlier[-1].tick}"
    ticks_b = [out.tick for out in env.outputs["b"]]
    assert ticks_b == list(range(ticks_b[0], ticks_b[0] + len(ticks_b))), "stream B ticks not consecutive"
    indices = counter_indices(env.outputs["b"], 0)
    position = 0
    for run in runs_b:
        run_indices = indices[position:position + len(run)]
        assert run_indices == list(range(run_indices[0], run_indices[0] + len(run))), "stream B lost a sample"
        position += len(run)

    # stream A keeps the residues of the tick
    ticks_a = [out.tick for out in env.outputs["a"]]
    assert len(ticks_a) >= 150, f"only {len(ticks_a)} stream A samples"
    assert all(tick % 10 == 9 for tick in ticks_a), "stream A sample off the modulo-10 grid"
    assert all(tick % 5 == 4 for tick in ticks_a)
    assert [out.gap for out in env.outputs["a"]].count(1) == len(offsets_ps) + 1


@cocotb.test()
@watchdog(20_000, clock="clk_fe")
async def gap_core_reset(dut):
    """A core reset alone mid-stream: registers and tick restart, access in the first cycle after it."""
    _, env, freq_a, samples_a, samples_b = await gap_case(dut, 40, fe_ref.RATE_4M, 1500)
    env.queue(samples_a, samples_b)
    for _ in range(500):
        await FallingEdge(dut.clk_fe)
    await Timer(env_offset_ps(), unit="ps")
    dut.core_rst_n.value = 0
    await Timer(1, unit="ns")
    assert int(dut.fe_tick.value) == 0, "fe_tick not zero in the core reset"
    reset_cycle = env.cycle
    for _ in range(12):
        await RisingEdge(dut.clk_core)
    await Timer(100, unit="ps")
    dut.core_rst_n.value = 1
    env.clear_outputs()

    # the request goes out at the next falling edge, so the first rising edge after the release takes it
    data, err = await env.access(STREAM_BASE["a"] + CTRL)
    assert (data, err) == (ctrl_word(1, fe_ref.RATE_2M), 0), f"first access after the core reset gave {data:#x}, err {err}"
    await env.wait_fed(20)

    # both streams are back at their reset settings, 2.046 Msps with IF 0
    assert env.outputs["b"] and env.outputs["b"][0].tick == 9, "stream B did not restart from tick 0"
    matches = []
    for start in range(reset_cycle - 10, reset_cycle + 30):
        model = fe_ref.StreamModel(fe_ref.RATE_2M)
        expected = model.run(entries_from(samples_b[start:], 0))
        if [(o.tick, o.i, o.q, o.gap) for o in expected[:len(env.outputs['b'])]] == \
                [(o.tick, o.i, o.q, o.gap) for o in env.outputs["b"]]:
            matches.append(start)
    assert len(matches) == 1, f"stream B after the core reset matches input starts {matches}"
    start = matches[0]
    count_b = len(env.outputs["b"])
    compare("stream A", env.outputs["a"],
            fe_ref.StreamModel(fe_ref.RATE_2M).run(entries_from(samples_a[start:], 0))[:len(env.outputs["a"])])
    assert count_b >= 90 and len(env.outputs["a"]) == count_b
    assert await env.read(STREAM_BASE["b"] + GAP_COUNT) == 1
    check_tap_flushes(env, "a", [env.outputs["a"][0].tick])
    check_tap_flushes(env, "b", [9])


@cocotb.test()
@watchdog(20_000, clock="clk_fe")
async def gap_rate_and_if_change(dut):
    """IF and rate writes each restart stream A at once with a gap flag, and drop the samples in flight."""
    rng = seeded(50)
    env = FeEnv(dut)
    await env.start()
    freqs = [rng.randrange(1 << 32) for _ in range(6)]
    await env.configure("a", fe_ref.RATE_20M, freq=freqs[0])
    await env.configure("b", fe_ref.RATE_20M)
    samples_a = random_samples(rng, 1600)
    samples_b = counter_samples(0, 1600)
    env.queue(samples_a, samples_b)
    # several writes, because the samples in flight at a write depend on where it falls between entries
    plan = [(IF_FREQ, freqs[n], fe_ref.RATE_20M, freqs[n]) for n in range(1, 5)]
    plan += [(CTRL, ctrl_word(1, fe_ref.RATE_4M), fe_ref.RATE_4M, freqs[4]),
             (IF_FREQ, freqs[5], fe_ref.RATE_4M, freqs[5])]
    write_times = []
    for offset, value, _, _ in plan:
        for _ in range(230 + rng.randrange(3)):
            await FallingEdge(dut.clk_fe)
        await Timer(rng.randrange(CORE_PERIOD_PS), unit="ps")
        await env.write(STREAM_BASE["a"] + offset, value)
        write_times.append(get_sim_time("ps"))
    assert int(dut.fe_a_rate.value) == fe_ref.RATE_4M
    await env.wait_fed(20)

    tick_offset = first_tick_of(env.outputs["b"])
    runs = split_runs(env.outputs["a"])
    assert len(runs) == len(plan) + 1, f"stream A has {len(runs)} runs"
    compare("stream A before the first write", runs[0],
            fe_ref.StreamModel(fe_ref.RATE_20M, freqs[0]).run(entries_from(samples_a, tick_offset))[:len(runs[0])])

    # a run never outlives the write that ends it, except for the sample shown in the acknowledge cycle
    position = 0
    for run, write_time in zip(runs, write_times):
        position += len(run)
        late = [t for t in env.output_times["a"][:position] if t > write_time]
        assert not late, f"{len(late)} samples of the old settings after the write at {write_time} ps"

    previous_tick = runs[0][-1].tick
    for (offset, _, rate, freq), run in zip(plan, runs[1:]):
        label = f"stream A after the write to {offset:#x}"
        ratio = 1 if rate == fe_ref.RATE_20M else 5
        matches = []
        for start_tick in range(run[0].tick - ratio + 1, run[0].tick + 1):
            first = start_tick - tick_offset
            expected = fe_ref.StreamModel(rate, freq).run(entries_from(samples_a[first:], start_tick))[:len(run)]
            if [(o.tick, o.i, o.q, o.gap) for o in expected] == [(o.tick, o.i, o.q, o.gap) for o in run]:
                matches.append(start_tick)
        assert matches, f"{label} matches no start"
        # the samples inside the notch chain at the write are dropped too, about ten at 20.46 Msps
        assert previous_tick < matches[0] <= previous_tick + 20, (
            f"{label} starts at tick {matches[0]}, previous run ended at {previous_tick}")
        previous_tick = run[-1].tick
    assert env.events["gap_a"] == len(plan) + 1
    # the notch input flags the first sample of every run, the samples dropped behind it carry none
    check_tap_gaps(env, "a", [run[0].tick for run in runs])
    # every write changed the IF or the rate
    check_tap_flushes(env, "a", [run[0].tick for run in runs])


async def write_pair(env, stream, first, second):
    """Two register writes to one stream, the second requested two cycles after the first."""
    base = STREAM_BASE[stream]
    await env.write(base + first[0], first[1])
    await env.write(base + second[0], second[1])


@cocotb.test()
@watchdog(30_000, clock="clk_fe")
async def flush_causes(dut):
    """Only writes that change RATE, BAND or IF_FREQ flush, and causes that meet before the next tap sample are ORed."""
    rng = seeded(110)
    env = FeEnv(dut)
    await env.start()
    freq = rng.randrange(1 << 32)
    other = (freq + 1 + rng.randrange((1 << 32) - 1)) & 0xFFFFFFFF
    third = (other + 1 + rng.randrange((1 << 32) - 1)) & 0xFFFFFFFF
    await env.configure("a", fe_ref.RATE_20M, freq=freq)
    await env.configure("b", fe_ref.RATE_20M)
    env.clear_outputs()
    env.queue(random_samples(rng, 3600), counter_samples(0, 3600))
    same_ctrl = ctrl_word(1, fe_ref.RATE_20M)
    band_ctrl = ctrl_word(1, fe_ref.RATE_20M, band=1)
    # (writes, flush expected on the first tap sample of the run they start)
    plan = [
        ([(IF_FREQ, freq)], False),
        ([(IF_FREQ, other)], True),
        ([(CTRL, same_ctrl)], False),
        ([(CTRL, band_ctrl)], True),
        ([(CTRL, band_ctrl)], False),
        ([(CTRL, ctrl_word(0, fe_ref.RATE_20M, band=1)), (CTRL, band_ctrl)], False),
        ([(IF_FREQ, third), (CTRL, band_ctrl)], True),
        ([(CTRL, band_ctrl), (IF_FREQ, freq)], True),
        ([(CTRL, band_ctrl), (IF_FREQ, freq)], False),
        ([(CTRL, same_ctrl), (CTRL, same_ctrl)], True),
        ([(IF_FREQ, other), (IF_FREQ, freq)], True),
    ]
    for writes, _ in plan:
        for _ in range(280 + rng.randrange(5)):
            await FallingEdge(dut.clk_fe)
        await Timer(rng.randrange(CORE_PERIOD_PS), unit="ps")
        if len(writes) == 1:
            await env.write(STREAM_BASE["a"] + writes[0][0], writes[0][1])
        else:
            await write_pair(env, "a", *writes)
    await env.wait_fed(20)

    runs = split_runs(env.outputs["a"])
    assert len(runs) == len(plan) + 1, f"stream A has {len(runs)} runs for {len(plan)} restarts"
    check_tap_gaps(env, "a", [run[0].tick for run in runs])
    wanted = [runs[0][0].tick] + [run[0].tick for run, (_, flush) in zip(runs[1:], plan) if flush]
    check_tap_flushes(env, "a", wanted)
    check_tap_flushes(env, "b", [env.outputs["b"][0].tick])
    assert await env.read(STREAM_BASE["a"] + GAP_COUNT) >= len(plan) + 1


@cocotb.test()
@watchdog(20_000, clock="clk_fe")
async def flush_in_holes(dut):
    """Writes inside holes of a 4.092 Msps stream: flags against the model, which ORs causes up to the next output."""
    rng = seeded(120)
    env = FeEnv(dut)
    await env.start()
    freqs = [rng.randrange(1 << 32) for _ in range(3)]
    await env.configure("a", fe_ref.RATE_4M, freq=freqs[0], dc_shift=5)
    await env.configure("b", fe_ref.RATE_20M)
    band = [0]

    def band_toggle():
        band[0] ^= 1
        return [(CTRL, ctrl_word(1, fe_ref.RATE_4M, band=band[0]))]

    def same_ctrl():
        return [(CTRL, ctrl_word(1, fe_ref.RATE_4M, band=band[0]))]

    # (first sample after the hole, writes in the hole, flush, new IF, one more missing sample after)
    events = [(200, same_ctrl, False, None, False),
              (300, lambda: [(IF_FREQ, freqs[1])], True, freqs[1], False),
              (400, lambda: [(IF_FREQ, freqs[1])], False, None, False)]
    # One sample, then a missing one. The restart after it is plain, and at four of the five
    # tick phases it comes before the run's first output, so the flush has to wait for it.
    for position in (500, 601, 702, 803, 904):
        events.append((position, band_toggle, True, None, True))
    events += [(1100, lambda: same_ctrl() + [(IF_FREQ, freqs[1])], False, None, False),
               (1200, lambda: [(IF_FREQ, freqs[2])] + same_ctrl(), True, freqs[2], False)]
    # The holes are long enough for the notch chain to drain before the writes, which
    # would otherwise drop the samples still inside it at the stream output.
    samples_a = random_samples(rng, 1400)
    for position, _, _, _, extra in events:
        for n in range(position - 30, position):
            samples_a[n].valid = 0
        if extra:
            samples_a[position + 1].valid = 0
    samples_b = counter_samples(0, 1400)
    first = env.queue(samples_a, samples_b)
    for position, writes, _, _, _ in events:
        while env.cycle < first + position - 8:
            await FallingEdge(dut.clk_fe)
        for offset, value in writes():
            await env.write(STREAM_BASE["a"] + offset, value)
    await env.wait_fed(20)

    first_tick = first_tick_of(env.outputs["b"])
    entries = entries_from(samples_a, first_tick)
    model = fe_ref.StreamModel(fe_ref.RATE_4M, freqs[0], 5)
    by_position = {position: (flush, freq) for position, _, flush, freq, _ in events}
    expected = []
    for n, entry in enumerate(entries):
        if n in by_position:
            flush, freq = by_position[n]
            entry.break_before = True
            entry.flush_before = flush
            if freq is not None:
                model.freq = freq
        out = model.step(entry)
        if out is not None:
            expected.append(out)
    compare("stream A", env.outputs["a"], expected)
    check_tap_flags(env, "a", expected)
    check_tap_flushes(env, "b", [env.outputs["b"][0].tick])
    # the flush of a hole and the plain restart after it met before an output at least once
    carried = 0
    for position, _, flush, _, extra in events:
        if extra:
            ticks = [out.tick for out in expected if first_tick + position <= out.tick < first_tick + position + 12]
            assert ticks, f"no output after the hole at {position}"
            carried += ticks[0] > first_tick + position + 1
    assert carried == 4, f"the flush met a later restart before an output {carried} times, not 4"
    flushes = sum(out.flush for out in expected)
    dut._log.info("%d outputs, %d gaps, %d flushes, %d flushes carried over a plain restart",
                  len(expected), sum(out.gap for out in expected), flushes, carried)


# overflow

@cocotb.test()
@watchdog(20_000, clock="clk_fe")
async def overflow_drop_count(dut):
    """Core clock stopped: entries are dropped, the tick stays exact, status, count and event are set."""
    _, env, freq_a, samples_a, samples_b = await gap_case(dut, 60, fe_ref.RATE_4M, 1000)
    env.queue(samples_a, samples_b)
    for _ in range(300):
        await FallingEdge(dut.clk_fe)
    env.stop_core_clock()
    for _ in range(40):
        await FallingEdge(dut.clk_fe)
    env.start_core_clock()
    await env.wait_fed(20)

    indices = counter_indices(env.outputs["b"], 0)
    tick_offset = env.outputs["b"][0].tick
    for index, out in zip(indices, env.outputs["b"]):
        assert out.tick == tick_offset + index, f"tick {out.tick} for input {index}"
    skipped = sorted(set(range(indices[-1] + 1)) - set(indices))
    assert skipped and skipped == list(range(skipped[0], skipped[-1] + 1)), f"skipped inputs {skipped}"
    assert await env.read(DROP_COUNT) == len(skipped), "DROP_COUNT"
    assert await env.read(OVF_COUNT) == 1 and env.events["ovf"] == 1
    assert (await env.read(STATUS)) & STATUS_OVF
    assert [out.gap for out in env.outputs["b"]].count(1) == 2

    entries = entries_from(samples_a[:indices[-1] + 1], tick_offset)
    entries = [entry for n, entry in enumerate(entries) if n not in skipped]
    entries[skipped[0]].break_before = True
    model = fe_ref.StreamModel(fe_ref.RATE_4M, freq_a)
    expected = model.run(entries)
    compare("stream A", env.outputs["a"], expected)
    # an overflow restarts both streams without a flush
    check_tap_gaps(env, "a", [out.tick for out in expected if out.gap])
    check_tap_flushes(env, "a", [expected[0].tick])
    check_tap_flushes(env, "b", [env.outputs["b"][0].tick])
    dut._log.info("%d entries dropped", len(skipped))


# registers

RW_REGISTERS = {CTRL: 0x1F, IF_FREQ: 0xFFFFFFFF, DC_CTRL: 0xF, HIST_WIN: 0xFFFFF}


@cocotb.test()
@watchdog(20_000, clock="clk_fe")
async def registers(dut):
    """Reset values, read back, refused writes to RO registers, errors on unmapped offsets."""
    rng = seeded(70)
    env = FeEnv(dut)
    await env.start()
    dut.fe_rst_n.value = 0
    for stream, base in STREAM_BASE.items():
        assert await env.read(base + CTRL) == 0x1
        for offset in (IF_FREQ, DC_CTRL, DC_I, HIST_WIN, GAP_COUNT, HIST_FILL):
            assert await env.read(base + offset) == 0, f"{stream} offset {offset:#x} not zero after reset"
        for offset, mask in RW_REGISTERS.items():
            value = rng.getrandbits(32)
            await env.write(base + offset, value)
            assert await env.read(base + offset) == value & mask, f"{stream} offset {offset:#x}"
        for offset in (DC_I, GAP_COUNT, MISS_COUNT, HIST_FILL, HIST_I, HIST_Q + 60):
            before = await env.read(base + offset)
            _, err = await env.access(base + offset, True, 0x1234)
            assert err == 1, f"write to RO {base + offset:#x} not refused"
            assert await env.read(base + offset) == before
    for offset in (OVF_COUNT, DROP_COUNT, TICK_LO, TICK_HI):
        _, err = await env.access(offset, True, 1)
        assert err == 1, f"write to RO {offset:#x} not refused"
    for offset in (0x014, 0x0FC, 0x124, 0x13C, 0x1C0, 0x1FC, 0x300, 0x800, 0xFFC):
        for write in (False, True):
            data, err = await env.access(offset, write, 0xFFFFFFFF)
            assert (data, err) == (0, 1), f"unmapped {offset:#x} gave data {data:#x}, err {err}"

    # tick registers follow fe_tick while entries flow
    tick_before = await env.read(TICK_LO)
    await env.release_fe_reset()
    for _ in range(30):
        await FallingEdge(dut.clk_fe)
    tick_after = await env.read(TICK_LO)
    assert tick_after > tick_before and await env.read(TICK_HI) == 0
    assert abs(tick_after - int(dut.fe_tick.value)) <= 1


# histogram restart

@cocotb.test()
@watchdog(20_000, clock="clk_fe")
async def hist_write_keeps_sample(dut):
    """A HIST_WIN write loses no sample: the new window starts with the sample of the acknowledge cycle."""
    env = FeEnv(dut)
    await env.start()
    await env.configure("b", fe_ref.RATE_20M)
    window = 100
    samples_b = counter_samples(0, 4000)
    rng = seeded(80)
    env.queue(random_samples(rng, 4000), samples_b)
    for _ in range(100):
        await FallingEdge(dut.clk_fe)
    first_tick = first_tick_of(env.outputs["b"])

    hits = 0
    for trial in range(8):
        # step the request through the phases of the entry rhythm
        while not int(dut.entry_valid.value):
            await FallingEdge(dut.clk_core)
        for _ in range(trial % 4):
            await FallingEdge(dut.clk_core)
        dut.ctl_rb_req.value = 1
        dut.ctl_rb_write.value = 1
        dut.ctl_rb_addr.value = STREAM_BASE["b"] + HIST_WIN
        dut.ctl_rb_wdata.value = window
        await FallingEdge(dut.clk_core)
        dut.ctl_rb_req.value = 0
        dut.ctl_rb_write.value = 0
        assert int(dut.fe_rb_ack.value) == 1
        in_ack = int(dut.entry_valid.value)
        start_tick = int(dut.entry_tick.value) + (0 if in_ack else 1)
        hits += in_ack

        for _ in range(window + 10):
            await FallingEdge(dut.clk_fe)
        assert (await env.read(STATUS)) & STATUS_HIST["b"], "window after the write did not complete"
        first = start_tick - first_tick
        expected = fe_ref.histogram(entries_from(samples_b[first:first + window], 0))[0]
        got = [await env.read(STREAM_BASE["b"] + HIST_I + 4 * k) for k in range(16)]
        assert sum(got) == window, f"trial {trial}: window holds {sum(got)} samples"
        assert got == expected, (f"trial {trial}: window does not start at the acknowledge cycle "
                                 f"(sample in it: {in_ack}), got {got}, expected {expected}")
        await env.write(STATUS, STATUS_HIST["b"])
    assert hits >= 2, f"only {hits} writes met a sample in their acknowledge cycle"


# notches

def chain_model(taps, engaged_from, seed, shift, step, freeze=False, engaged_until=None):
    """Stream output of a chain whose notch 0 is seeded before tap number engaged_from."""
    notch = notch_ref.Notch()
    outputs = []
    for n, (_, tick, i, q) in enumerate(taps):
        u = (i << notch_ref.SHIFT_IN, q << notch_ref.SHIFT_IN)
        engage = n >= engaged_from and (engaged_until is None or n < engaged_until)
        y = notch.step(u, engage, shift=shift, step=step, freeze=freeze,
                       seed=seed if n == engaged_from else None)
        outputs.append((tick,) + notch_ref.output(y))
    return outputs, notch.freq


@cocotb.test()
@watchdog(30_000, clock="clk_fe")
async def notch_tap_and_bypass(dut):
    """Disengaged notches pass the tap exactly, 29 cycles later; an engaged notch follows its model and removes a tone."""
    rng = seeded(90)
    env = FeEnv(dut)
    await env.start()
    await env.configure("a", fe_ref.RATE_20M, freq=rng.randrange(1 << 32))
    await env.configure("b", fe_ref.RATE_4M, freq=rng.randrange(1 << 32))
    env.clear_outputs()
    env.queue(random_samples(rng, 800), random_samples(rng, 800))
    await env.wait_fed()
    for stream in ("a", "b"):
        taps = env.taps[stream]
        outs = env.outputs[stream]
        assert len(taps) > 100 and len(outs) == len(taps), f"stream {stream}: {len(taps)} taps, {len(outs)} outputs"
        for tap, out, when in zip(taps, outs, env.output_times[stream]):
            assert (tap[1], tap[2], tap[3]) == (out.tick, out.i, out.q), f"stream {stream}: output differs from tap"
            assert when - tap[0] == 29 * CORE_PERIOD_PS, f"stream {stream}: tap to output {when - tap[0]} ps"

    # a tone with a little noise on stream A, IF 0, DC removal off
    await env.configure("a", fe_ref.RATE_20M, freq=0)
    tone = 0.05
    count = 3000
    tone_samples = []
    for n in range(count):
        angle = 2 * math.pi * tone * n
        code_i = max(-8, min(7, round(7 * math.cos(angle) - 0.5 + rng.uniform(-0.5, 0.5))))
        code_q = max(-8, min(7, round(7 * math.sin(angle) - 0.5 + rng.uniform(-0.5, 0.5))))
        tone_samples.append(Sample(1, code_i & 0xF, code_q & 0xF, 3))
    shift, step = 5, 14
    seed = int(tone * 2 ** 32) + (1 << 21)
    env.clear_outputs()
    env.queue(tone_samples, random_samples(rng, count))
    for _ in range(400):
        await FallingEdge(dut.clk_fe)
    await FallingEdge(dut.clk_core)
    env.notch_control(seed=1, freq=[seed] + [0] * 7, shift=shift, step=step)
    await FallingEdge(dut.clk_core)
    seed_time = get_sim_time("ps")
    env.notch_control(engage=1, freq=[seed] + [0] * 7, shift=shift, step=step)
    await env.wait_fed()
    taps = env.taps["a"]
    engaged_from = next(n for n, tap in enumerate(taps) if tap[0] >= seed_time)
    expected, final_freq = chain_model(taps, engaged_from, seed, shift, step)
    got = [(out.tick, out.i, out.q) for out in env.outputs["a"]]
    assert len(got) == len(expected), f"{len(got)} outputs, model {len(expected)}"
    for n, (g, e) in enumerate(zip(got, expected)):
        assert g == e, f"output {n} ({n - engaged_from} after the seed) is {g}, model {e}"
    reported = int(dut.fe_notch_freq.value) & 0xFFFFFFFF
    assert reported == final_freq, f"notch frequency {reported:#x}, model {final_freq:#x}"

    def tone_power(values):
        total = sum(complex(i, q) * complex(math.cos(2 * math.pi * tone * k), -math.sin(2 * math.pi * tone * k))
                    for k, (i, q) in enumerate(values))
        return abs(total / len(values)) ** 2

    tail = slice(len(taps) - 1000, len(taps))
    before = tone_power([(t[2], t[3]) for t in taps[tail]])
    after = tone_power([(g[1], g[2]) for g in got[tail]])
    depth = 10 * math.log10(before / max(after, 1e-12))
    dut._log.info("tone removed by %.1f dB, notch at %#x for a tone at %#x", depth, reported, int(tone * 2 ** 32))
    assert depth > 20, f"notch removes only {depth:.1f} dB"


@cocotb.test()
@watchdog(20_000, clock="clk_fe")
async def notch_freeze_and_disengage(dut):
    """A frozen notch keeps its seed frequency and follows the model; once disengaged the output is the tap again."""
    rng = seeded(100)
    env = FeEnv(dut)
    await env.start()
    await env.configure("a", fe_ref.RATE_20M, freq=0)
    await env.configure("b", fe_ref.RATE_20M)
    tone = -0.12
    count = 2400
    samples = []
    for n in range(count):
        angle = 2 * math.pi * tone * n
        code_i = max(-8, min(7, round(6 * math.cos(angle) - 0.5 + rng.uniform(-1, 1))))
        code_q = max(-8, min(7, round(6 * math.sin(angle) - 0.5 + rng.uniform(-1, 1))))
        samples.append(Sample(1, code_i & 0xF, code_q & 0xF, 3))
    shift, step = 4, 16
    seed = (int(tone * 2 ** 32) - (1 << 20)) & 0xFFFFFFFF
    env.clear_outputs()
    env.queue(samples, random_samples(rng, count))
    for _ in range(300):
        await FallingEdge(dut.clk_fe)
    await FallingEdge(dut.clk_core)
    env.notch_control(seed=1, freq=[seed] + [0] * 7, freeze=1, shift=shift, step=step)
    await FallingEdge(dut.clk_core)
    seed_time = get_sim_time("ps")
    env.notch_control(engage=1, freq=[seed] + [0] * 7, freeze=1, shift=shift, step=step)
    for _ in range(1200):
        await FallingEdge(dut.clk_fe)
    assert int(dut.fe_notch_freq.value) & 0xFFFFFFFF == seed, "a frozen notch moved"
    await FallingEdge(dut.clk_core)
    env.notch_control(engage=0, freq=[seed] + [0] * 7, freeze=1, shift=shift, step=step)
    release_time = get_sim_time("ps")
    await env.wait_fed()
    taps = env.taps["a"]
    engaged_from = next(n for n, tap in enumerate(taps) if tap[0] >= seed_time)
    engaged_until = next(n for n, tap in enumerate(taps) if tap[0] >= release_time)
    expected, final_freq = chain_model(taps, engaged_from, seed, shift, step, freeze=True,
                                       engaged_until=engaged_until)
    got = [(out.tick, out.i, out.q) for out in env.outputs["a"]]
    assert len(got) == len(expected), f"{len(got)} outputs, model {len(expected)}"
    for n, (g, e) in enumerate(zip(got, expected)):
        assert g == e, f"output {n} ({n - engaged_from} after the seed) is {g}, model {e}"
    assert final_freq == seed
    assert all(g[1:] == (tap[2], tap[3]) for g, tap in zip(got[engaged_until:], taps[engaged_until:])), \
        "disengaged notch changed the stream"
    assert any(g[1:] != (tap[2], tap[3]) for g, tap in zip(got[engaged_from:engaged_until], taps[engaged_from:engaged_until]))

"""MBOC signals through BOC(1,1) replicas at the top: memory-code jobs on CBOC and TMBOC, and a CBOC channel in
closed loops, against the model."""
import cocotb
import numpy as np

import top_fe
import top_memcode
from mgn_model import boc, codes, lpa, trk, trksig
from mgn_model import fe as model_fe
from mgn_model import firmware as model_fw
from mgn_model import gen as model_gen
from mgn_model import job as model_job
from mgn_watchdog import watchdog
from test_top_jobs import JobBench, seed
from test_top_memcode import memory_job, run_checked
from test_top_trk import loop_coefficients, start_on
from top_fw import Report
from top_trk import TrackingTop, Watched

# The BOC(6,1) half-period is 1/12 chip, which only the 20.46 Msps stream keeps (1.67 samples); the 4.092
# Msps decimation filter takes the part away before the replica sees it.
RATE = model_fw.RATE_20M
CHIP_RATE = codes.CA_CHIP_RATE
STEPS = CHIP_RATE / trksig.TICK_HZ
CBOC_LENGTH = 255
# Whole groups of 33 keep the TMBOC chips in their places from one period to the next, and seven groups
# stay within the four points per chip that BOC_RATE allows a 1,024-point job.
TMBOC_LENGTH = 7 * boc.TMBOC_GROUP
JOB_OFFSET = 50

# losses of a pilot in a BOC(1,1) replica, from make stats-mboc
STATS_LOSS_DB = dict(cboc=0.36, tmboc=1.12)
# Against the model's noise-free figure on the same stimulus and words. Both runs share the noise, which
# then moves the figure only through its cross term and its power, about 0.01 dB at 57 dB-Hz over 18
# dumps. The rest covers the 4-bit port quantizer, which acts on two different signals.
TRACKING_TOLERANCE_DB = 0.1
# The tolerance make stats-mboc gives the same figure. A peak cell can lie an eighth of a chip off the
# correlation peak, where the BOC(6,1) chips no longer cancel exactly in a BOC(1,1) replica.
JOB_TOLERANCE_DB = 0.3


def e1_components(pilot_chips, data_chips, bits, mboc=True):
    """E1-like pilot and data at half the power each: CBOC with the minus sign on the pilot, or plain
    BOC(1,1) for the reference."""
    shape = dict(mboc="cboc") if mboc else dict(boc_k=2)
    pilot = trksig.Component(code=pilot_chips, share=0.5, mboc_pilot=True, **shape)
    data = trksig.Component(code=data_chips, share=0.5, mboc_pilot=False, data=bits, data_chips=len(data_chips),
                            **shape)
    return [pilot, data]


def cell_power(report):
    """Peak value above the mean noise cell."""
    return report.peaks[0].value - report.noise_sum / report.noise_cells


def loss_db(reference, measured):
    return float(10.0 * np.log10(reference / measured))


@cocotb.test()
@watchdog(600_000)
async def cboc_e1_like_jobs(tb):
    """E1-like CBOC at 20.46 Msps, data (plus sign, a data bit per period) and pilot (minus sign, a 25-bit
    overlay) on 255-chip memory codes at 55 dB-Hz each: a BOC(1,1) job for each code, two passes over
    three bins. Reports and grid dumps equal the model, and both codes peak on the same point."""
    bench = JobBench(tb)
    code_set = top_memcode.CodeSet(base=0x0600)
    pilot_chips, pilot_base = code_set.code(CBOC_LENGTH, seed() + 400)
    data_chips, data_base = code_set.code(CBOC_LENGTH, seed() + 401)
    rng = np.random.default_rng(seed() + 402)
    common = dict(chip_rate=CHIP_RATE, cn0_dbhz=55.0, doppler=-350.0, code_phase=float(rng.uniform(0, CBOC_LENGTH)),
                  mboc="cboc")
    data = model_gen.Satellite(code=data_chips, mboc_pilot=False, data=rng.integers(0, 2, 64), data_periods=1,
                               **common)
    pilot = model_gen.Satellite(code=pilot_chips, mboc_pilot=True, overlay=tuple(boc.overlay_like(25, seed() + 403)),
                                **common)
    await bench.capture([data, pilot], samples=12_000, rng_seed=seed() + 404)
    await top_memcode.load_memory(bench.env, code_set.image)

    peaks = {}
    for name, base in (("pilot", pilot_base), ("data", data_base)):
        job = memory_job(CBOC_LENGTH, base, RATE, 10, passes=2, nrot=3, rot_first=-1, carrier=0.0,
                         start_tick=bench.t0 + JOB_OFFSET, tag=0xC0 + len(peaks))
        report, _ = await run_checked(bench.env, bench.fw, job.descriptor(), bench.codes_i[JOB_OFFSET:],
                                      bench.codes_q[JOB_OFFSET:], code_set.memory)
        assert report.peaks[0].valid, f"no valid peak on the {name} code"
        peaks[name] = report.peaks[0]
        bench.env.log.info(f"{name}: peak point {report.peaks[0].point} bin {report.peaks[0].bin}, PSNR "
                           f"{report.psnr_db:.2f} dB")
    apart = abs(peaks["pilot"].point - peaks["data"].point)
    assert apart <= 1, f"pilot peak at point {peaks['pilot'].point}, data peak at {peaks['data'].point}"


@cocotb.test()
@watchdog(900_000)
async def tmboc_l1c_like_job(tb):
    """An L1C-like TMBOC pilot at 20.46 Msps and 60 dB-Hz on a 231-chip memory code with an overlay bit per
    period, one BOC(1,1) job of four passes. Report and grid dump equal the model, and the peak cell
    stands the TMBOC loss below the model's job on a BOC(1,1) pilot of the same C/N0 and noise."""
    bench = JobBench(tb)
    code_set = top_memcode.CodeSet(base=0x0700)
    chips, base = code_set.code(TMBOC_LENGTH, seed() + 410)
    rng = np.random.default_rng(seed() + 411)
    common = dict(code=chips, chip_rate=CHIP_RATE, cn0_dbhz=60.0, doppler=420.0,
                  code_phase=float(rng.uniform(0, TMBOC_LENGTH)), overlay=tuple(boc.overlay_like(40, seed() + 412)))
    samples = 23_000
    noise_seed = seed() + 413
    await bench.capture([model_gen.Satellite(mboc="tmboc", **common)], samples=samples, rng_seed=noise_seed)
    await top_memcode.load_memory(bench.env, code_set.image)
    job = memory_job(TMBOC_LENGTH, base, RATE, 10, passes=4, nrot=3, rot_first=-1, carrier=0.0,
                     start_tick=bench.t0 + JOB_OFFSET, tag=0xC8)
    desc = job.descriptor()
    report, _ = await run_checked(bench.env, bench.fw, desc, bench.codes_i[JOB_OFFSET:], bench.codes_q[JOB_OFFSET:],
                                  code_set.memory)
    assert report.peaks[0].valid, "no valid peak on the TMBOC pilot"

    # the same noise draw with a BOC(1,1) pilot in place of the TMBOC one
    source = model_gen.Stream(rate=model_gen.FS_FE, satellites=[model_gen.Satellite(boc_k=2, **common)])
    played = model_gen.front_end(source, samples, np.random.default_rng(noise_seed), bits=2)
    codes_i, codes_q = top_fe.snapshot_codes(played, bench.stream.threshold)
    reference = Report.decode(list(model_job.run(desc, codes_i[JOB_OFFSET:], codes_q[JOB_OFFSET:],
                                                 memory=code_set.memory).report))
    assert (reference.peaks[0].point, reference.peaks[0].bin) == (report.peaks[0].point, report.peaks[0].bin), \
        f"BOC(1,1) peak at {reference.peaks[0]}, TMBOC peak at {report.peaks[0]}"
    loss = loss_db(cell_power(reference), cell_power(report))
    bench.env.log.info(f"TMBOC peak point {report.peaks[0].point}, PSNR {report.psnr_db:.2f} dB against "
                       f"{reference.psnr_db:.2f} dB; peak cell {loss:.3f} dB below the BOC(1,1) pilot's "
                       f"(make stats-mboc {STATS_LOSS_DB['tmboc']} dB)")
    assert abs(loss - STATS_LOSS_DB["tmboc"]) <= JOB_TOLERANCE_DB, \
        f"TMBOC loss {loss:.3f} dB in the peak cell, model {STATS_LOSS_DB['tmboc']} dB within {JOB_TOLERANCE_DB} dB"


class MbocChannel:
    """A BOC(1,1) channel on the pilot of an MBOC signal, with the same signal in BOC(1,1) beside it."""

    def __init__(self, top, rng, code_set, channel, stream, kind, length, seed_offset):
        pilot_chips, pilot_base = code_set.code(length, seed() + seed_offset)
        data_chips, _ = code_set.code(length, seed() + seed_offset + 1)
        self.kind = kind
        self.bits = rng.integers(0, 2, 64)
        self.chips = (pilot_chips, data_chips)
        self.placement = dict(chip_rate=CHIP_RATE, carrier_hz=trksig.L1_HZ, doppler=float(rng.uniform(-1500, 1500)),
                              code_phase=float(rng.uniform(0, length)), carrier_phase=float(rng.random()))
        fields = boc.memory_fields(length, pilot_base, boc_k=2)
        config = trk.ChannelConfig(fields=fields, memory=code_set.memory, dump_ms=1, epoch_steps=0, spacing_el=32,
                                   spacing_v=128)
        self.watched = Watched(channel=channel, stream=stream, config=config, start=None)
        self.coefficients = loop_coefficients(top.rates[stream], STEPS, length=length)

    def signal(self, mboc=True, cn0=60.0):
        """E1-like (CBOC pilot and data at half the power each) or L1C-like (TMBOC pilot at three quarters,
        BOC(1,1) data in quadrature), or the same with BOC(1,1) in place of every MBOC waveform."""
        pilot_chips, data_chips = self.chips
        if self.kind == "cboc":
            components = e1_components(pilot_chips, data_chips, self.bits, mboc)
        else:
            pilot = trksig.Component(code=pilot_chips, share=0.75, **(dict(mboc="tmboc") if mboc else dict(boc_k=2)))
            data = trksig.Component(code=data_chips, share=0.25, quadrature=True, boc_k=2, data=self.bits,
                                    data_chips=len(data_chips))
            components = [pilot, data]
        return trksig.Signal(components=components, cn0_dbhz=cn0, **self.placement)

    def prompt_power(self, stream):
        w = self.watched
        channel = trk.Channel(w.config, w.start, freq_changes=list(w.words[1:]), gens=[(w.start.tick, w.gen)])
        return np.array([d.sums[4] ** 2 + d.sums[5] ** 2 for d in channel.run(stream).dumps], dtype=np.float64)

    def losses(self, top, reference, samples, first_seq=7):
        """The design's prompt loss against the BOC(1,1) stream, and the model's along the same words without
        noise, over the dumps from first_seq on (the earlier ones hold the pull-in)."""
        kept = [d for d in self.watched.dumps if d.seq >= first_seq]
        index = [d.seq - 1 for d in kept]
        design = np.array([d.sums[4] ** 2 + d.sums[5] ** 2 for d in kept], dtype=np.float64)
        measured = loss_db(self.prompt_power(reference)[index].mean(), design.mean())

        def noise_free(mboc):
            stream = trksig.stream_samples([self.signal(mboc, cn0=80.0)], trksig.RATE_20M, 0, samples, None,
                                           noise=False)
            stream.tick = stream.tick + top.t0
            return self.prompt_power(stream)[index].mean()

        return measured, loss_db(noise_free(False), noise_free(True)), len(kept)


@cocotb.test()
@watchdog(900_000)
async def mboc_closed_loops(tb):
    """BOC(1,1) channels in closed loops at 20.46 Msps on the pilot of an E1-like CBOC signal (57 dB-Hz per
    component) on stream A and of an L1C-like TMBOC signal (58.75 dB-Hz pilot) on stream B, started 60 Hz
    off. Every dump and loop word equals the model chain, and each prompt power stands the model's
    noise-free loss below a BOC(1,1) signal of the same C/N0 and noise, taken along the same words."""
    top = TrackingTop(tb)
    await top.start(rate_b=trksig.RATE_20M)
    rng = np.random.default_rng(seed() * 17 + 5)
    code_set = top_memcode.CodeSet(base=0x0800)
    benches = [MbocChannel(top, rng, code_set, 5, 0, "cboc", CBOC_LENGTH, 420),
               MbocChannel(top, rng, code_set, 17, 1, "tmboc", TMBOC_LENGTH, 430)]
    assist = lpa.LoopAssist()
    for bench in benches:
        assist.coefficients[bench.watched.channel] = bench.coefficients
        await top.set_coefficients(bench.watched.channel, bench.coefficients)
    await top_memcode.load_memory(top.env, code_set.image)
    samples = int(3_000 + 25 * CBOC_LENGTH / STEPS)
    noise = rng.bit_generator.state
    signals = [bench.signal() for bench in benches]
    await top.play([signals[0]], [signals[1]], samples, rng)
    for bench, signal, error in zip(benches, signals, (60.0, -60.0)):
        await start_on(top, bench.watched, signal, 3_000, freq_error=error)
    watched = [bench.watched for bench in benches]
    await top.follow([w.channel for w in watched], top.t0 + samples - 1_000)
    top.check_closed_loops(watched, assist, min_dumps=22)

    # both streams again from the same noise, as played and then with BOC(1,1) in place of the MBOC waveforms
    again = np.random.default_rng()
    again.bit_generator.state = noise
    states, steps = [], []
    for stream, signal in enumerate(signals):
        states.append(again.bit_generator.state)
        ports, step = trksig.port_samples([signal], samples, again, bits=4)
        steps.append(step)
        assert np.array_equal(ports.i, top.ports[stream].i) and np.array_equal(ports.q, top.ports[stream].q), \
            f"the replayed noise of stream {stream} differs from the played one"
    problems = []
    for bench, state, step in zip(benches, states, steps):
        w = bench.watched
        again.bit_generator.state = state
        ports, _ = trksig.port_samples([bench.signal(False)], samples, again, bits=4, step=step)
        reference = model_fe.run_stream(ports.i, ports.q, ports.mode, ports.valid, top.rates[w.stream],
                                        first_tick=top.t0)
        measured, expected, count = bench.losses(top, reference, samples)
        top.env.log.info(f"{bench.kind}: prompt power over {count} dumps {measured:.3f} dB below the BOC(1,1) "
                         f"signal's; model without noise {expected:.3f} dB, make stats-mboc "
                         f"{STATS_LOSS_DB[bench.kind]} dB")
        if abs(measured - expected) > TRACKING_TOLERANCE_DB:
            problems.append(f"{bench.kind} loss {measured:.3f} dB, model {expected:.3f} dB within "
                            f"{TRACKING_TOLERANCE_DB} dB")
    assert not problems, "; ".join(problems)

"""Jobs on decimated streams with an IF and DC removal through the model's front end, a job across a capture re-arm,
and reader 1 status while a window waits for the first sample of a session."""
import os

import cocotb
import numpy as np

import top_fe
import top_jobs
from mgn_model import codes as model_codes
from mgn_model import fe as model_fe
from mgn_model import firmware as model_fw
from mgn_model import gen as model_gen
from mgn_model import job as model_job
from mgn_model import snap as model_snap
from test_top_jobs import check_report, compare_dump
from top_env import TopEnv
from top_fw import Firmware

DUMP_BASE = 0x0900_0000
SAMPLES = 30000
# threshold of the 20.46 Msps stream B, whose first sample dates the run of stream A
TIMING_THRESH = 32


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


async def configure_stream_a(env, rate, if_word, dc_shift):
    await env.write("fe", "A_CTRL", 1 | rate << 1)
    await env.write("fe", "A_IF_FREQ", if_word)
    await env.write("fe", "A_DC_CTRL", dc_shift)


async def arm_capture(env, stream, threshold):
    """Arm capture of one stream; returns the session tag that was current before."""
    tag = await env.read("snap", "STATUS") >> 16
    await env.write("snap", "CTRL", 0)
    await env.write("snap", "THRESH", threshold)
    await env.write("snap", "CTRL", 1 | stream << 2)
    return tag


async def session_start(env, stream, old_tag, timeout_cycles=20000):
    """Wait for the session that follows old_tag on this stream; returns its first tick."""
    waited = 0
    while True:
        status = await env.read("snap", "STATUS")
        if status >> 16 != old_tag and status >> 6 & 1 == stream:
            break
        assert waited < timeout_cycles, f"no capture session on stream {stream}"
        await env.cycles(100)
        waited += 100
    low = await env.read("snap", "SESSION_TICK_LO")
    high = await env.read("snap", "SESSION_TICK_HI")
    return low | (high & 0xFFFF) << 32


async def decimated_job(tb, rate, bits, if_hz, dc_db, dc_shift, log2n, rng_seed):
    """Stream A at a decimating rate with IF, DC offset and DC removal, one job bit-exact to the model.

    Stream B runs at 20.46 Msps with its first valid sample on the same line as
    stream A's, so a capture of B gives the tick of A's first input sample. The
    model's front end needs it, because the decimators keep the tick phase.
    """
    env = TopEnv(tb)
    fw = Firmware(env, ring_log2=4)
    await env.start()
    await fw.setup_ring()
    if_word = model_fw.freq_word(if_hz, model_gen.FS_FE)
    await configure_stream_a(env, rate, if_word, dc_shift)
    await top_jobs.configure_front_end(env, 1, top_jobs.RATE_20M, 0)

    # stream A with a DC offset (a tone at minus the IF), stream B noise
    rng = np.random.default_rng(rng_seed)
    sat = model_gen.Satellite(code=model_codes.test255(), cn0_dbhz=52.0, doppler=float(rng.uniform(-1500, 1500)),
                              code_phase=float(rng.uniform(0, 255)), carrier_phase=float(rng.random()))
    source = model_gen.Stream(rate=model_gen.FS_FE, if_hz=if_hz, satellites=[sat],
                              tones=[model_gen.Tone(freq=-if_hz, power_db=dc_db)])
    ports_a = model_gen.front_end(source, SAMPLES, rng, bits=bits)
    ports_b = model_gen.front_end(model_gen.Stream(rate=model_gen.FS_FE), SAMPLES, rng, bits=2)
    stream = top_jobs.StreamSetup(env)
    old_tag = await arm_capture(env, 1, TIMING_THRESH)
    await stream.play_samples(ports_a, ports_b, name="frontend_samples.txt")
    first_tick = await session_start(env, 1, old_tag)

    # the model's front end over every played sample of stream A
    out = model_fe.run_stream(ports_a.i, ports_a.q, ports_a.mode, ports_a.valid, rate, if_freq=if_word,
                              dc_shift=dc_shift, first_tick=first_tick)
    level = np.sqrt(np.mean(out.i.astype(np.float64) ** 2 + out.q.astype(np.float64) ** 2) / 2.0)
    threshold = int(round(model_gen.SNAP_THRESHOLD * level))
    t0 = await session_start(env, 0, await arm_capture(env, 0, threshold))
    i_codes, q_codes = model_snap.job_samples(out, threshold, t0, rate)
    await top_fe.check_snapshot(env, t0, i_codes, q_codes, count=512)

    job = top_jobs.short_job_model(rate=rate, code=255, log2n=log2n, passes=2, detector=model_fw.DET_PCND,
                                   nrot=4, rot_first=-2, tag=0x51, dump=True, dump_addr=DUMP_BASE,
                                   start_tick=t0, thresh_db=6.0)
    desc = job.descriptor()
    assert top_jobs.samples_needed(desc) <= len(i_codes), "sample file too short for the job"
    expected = model_job.run(desc, i_codes, q_codes)
    result = await fw.push(desc)
    assert result.accepted, f"push refused with reason {result.reason}"
    (report,) = await fw.wait_reports(1, timeout_cycles=4 * SAMPLES * 3 + 200000)
    check_report(report, expected, desc, result.seq)
    compare_dump(env.mem.qwords(DUMP_BASE, len(expected.dump)), expected.dump, desc)

    # DC accumulators after the last sample, against the model's loop over every valid sample
    await env.wait_for(lambda: not env.player.active, timeout_cycles=4 * SAMPLES)
    await env.cycles(200)
    state = model_fe.DcState()
    valid = ports_a.valid.astype(bool)
    model_fe.dc_removal(model_fe.decode(ports_a.i, ports_a.mode)[valid], model_fe.decode(ports_a.q, ports_a.mode)[valid],
                        dc_shift, state)
    dc_i = signed(await env.read("fe", "A_DC_I"), 32)
    dc_q = signed(await env.read("fe", "A_DC_Q"), 32)
    assert (dc_i, dc_q) == (state.i, state.q), f"DC accumulators ({dc_i}, {dc_q}), model ({state.i}, {state.q})"
    tb._log.info("rate %d, IF %.0f Hz, peak point %d bin %d, PSNR %.2f dB, DC (%d, %d)", rate, if_hz,
                 report.peaks[0].point, report.peaks[0].bin, report.psnr_db, dc_i, dc_q)


@cocotb.test()
async def job_2m_if_dc(tb):
    """2.046 Msps, 4-bit samples, IF of 1.25 MHz, a DC offset and DC removal with shift 8."""
    await decimated_job(tb, top_jobs.RATE_2M, bits=4, if_hz=1.25e6, dc_db=0.0, dc_shift=8, log2n=9,
                        rng_seed=seed() + 40)


@cocotb.test()
async def job_4m_if_dc(tb):
    """4.092 Msps, 3-bit samples, IF of -830 kHz, a DC offset and DC removal with shift 6."""
    await decimated_job(tb, top_jobs.RATE_4M, bits=3, if_hz=-0.83e6, dc_db=-3.0, dc_shift=6, log2n=10,
                        rng_seed=seed() + 41)


@cocotb.test()
async def job_pushed_between_rearm_and_first_sample(tb):
    """A job pushed after capture is armed again but before its first sample waits for the new session
    and is bit-exact, rather than ending with the gap status of the old session."""
    env = TopEnv(tb)
    fw = Firmware(env, ring_log2=4)
    await env.start()
    await fw.setup_ring()
    stream = top_jobs.StreamSetup(env)
    await stream.configure(rate=top_jobs.RATE_20M)
    rng = np.random.default_rng(seed() + 42)
    await stream.start_capture()
    await stream.play_noise(3000, seed=seed() + 43)
    await env.cycles(500)
    await env.wait_for(lambda: not env.player.active, timeout_cycles=20000)
    # the last played sample is still in the front-end chain (29 cycles from
    # tap to output behind the notches), and it would open the new session
    await env.cycles(100)
    old_tag = await stream.session_tag()

    # re-arm with the player quiet, and push a job that starts in the coming session
    await stream.start_capture()
    tick = await env.read("fe", "TICK_LO")
    tick |= (await env.read("fe", "TICK_HI")) << 32
    start = tick + 3000
    job = top_jobs.short_job_model(rate=top_jobs.RATE_20M, code=127, log2n=8, passes=2, nrot=2, rot_first=-1,
                                   tag=0x5C, dump=True, dump_addr=DUMP_BASE, start_tick=start, thresh_db=6.0)
    desc = job.descriptor()
    result = await fw.push(desc)
    assert result.accepted, f"push refused with reason {result.reason}"
    await env.cycles(3000)
    assert await stream.session_tag() == old_tag, "a session started without samples"

    sat = model_gen.Satellite(code=model_codes.test127(), cn0_dbhz=50.0, doppler=700.0, code_phase=33.0)
    played = model_gen.front_end(model_gen.Stream(rate=model_gen.FS_FE, satellites=[sat]), 20000, rng, bits=2)
    await stream.play_samples(played, name="rearm_samples.txt")
    (report,) = await fw.wait_reports(1, timeout_cycles=400000)
    t0 = await stream.session_tick()
    assert t0 <= start, f"new session starts at {t0}, after the job's start {start}"
    codes_i, codes_q = top_fe.snapshot_codes(played, stream.threshold)
    expected = model_job.run(desc, codes_i[start - t0:], codes_q[start - t0:])
    check_report(report, expected, desc, result.seq)
    compare_dump(env.mem.qwords(DUMP_BASE, len(expected.dump)), expected.dump, desc)


RD_BUSY, RD_WAIT = 1 << 0, 1 << 1
EVENT_RD1_ERR = 1 << 2


async def fe_tick(env):
    low = await env.read("fe", "TICK_LO")
    return low | (await env.read("fe", "TICK_HI")) << 32


async def request_reader1(env, tick, length):
    await env.write("snap", "RD1_CTRL", 1)
    await env.write("snap", "RD1_TICK_LO", tick & top_fe.MASK32)
    await env.write("snap", "RD1_TICK_HI", tick >> 32)
    await env.write("snap", "RD1_LEN", length)
    await env.write("snap", "RD1_CMD", 1)


async def waiting_status(env, length, session_tick, polls=3):
    """RD1_STATUS polled while no session sample has arrived; returns the readings that are not BUSY
    and WAIT with REMAIN equal to the window length."""
    wrong = []
    for _ in range(polls):
        status = await env.read("snap", "RD1_STATUS")
        if status & (RD_BUSY | RD_WAIT) != RD_BUSY | RD_WAIT or status >> 8 != length:
            wrong.append(f"RD1_STATUS 0x{status:08x}")
        await env.cycles(200)
    assert await fe_tick(env) < session_tick, "the session started while the status was polled"
    return wrong


async def finish_reader1(env, expected_i, expected_q):
    """Wait for the window to end; it must deliver the expected codes without an error."""
    waited = 0
    while await env.read("snap", "RD1_STATUS") & RD_BUSY:
        assert waited < 40000, "reader 1 window did not finish"
        await env.cycles(200)
        waited += 200
    count = await env.read("snap", "RD1_COUNT")
    sig = await env.read("snap", "RD1_SIG")
    events = await env.read("snap", "EVENTS")
    assert not events & EVENT_RD1_ERR, f"the window ended with an error (RD1_STATUS 0x{await env.read('snap', 'RD1_STATUS'):08x})"
    assert count == len(expected_i), f"reader 1 delivered {count} of {len(expected_i)} samples"
    want = top_fe.signature(expected_i, expected_q)
    assert sig == want, f"RD1_SIG 0x{sig:08x}, expected 0x{want:08x}"


@cocotb.test()
async def reader1_waits_after_rearm_in_gap(tb):
    """A window that ended with the no-data error, capture re-armed in a gap, and a new window requested for
    the coming session: RD1_STATUS reads BUSY and WAIT with REMAIN the new length until the session starts."""
    env = TopEnv(tb)
    await env.start()
    stream = top_jobs.StreamSetup(env)
    await stream.configure(rate=top_jobs.RATE_20M)
    await stream.start_capture()
    rng = np.random.default_rng(seed() + 51)
    first, gap, second = 1500, 1200, 600
    played = model_gen.front_end(model_gen.Stream(rate=model_gen.FS_FE), first + gap + second, rng, bits=2,
                                 gaps=[(first, gap)])
    await stream.play_samples(played, name="reader_rearm_samples.txt")
    await env.cycles(3 * (top_jobs.LEAD_IN + 100))
    t0 = await stream.session_tick()
    new_t0 = t0 + first + gap
    while await fe_tick(env) < t0 + first + 100:
        await env.cycles(150)

    # a window past the end of the first part waits, and stopping capture ends it with no data
    last = await stream.last_tick()
    await request_reader1(env, last - 15, 60)
    await env.cycles(100)
    await env.write("snap", "CTRL", 0)
    await env.cycles(50)
    status = await env.read("snap", "RD1_STATUS")
    assert status & RD_BUSY == 0 and status >> 4 & 3 == 2, f"RD1_STATUS 0x{status:08x} after the stop"
    assert await env.read("snap", "RD1_COUNT") == 16

    await env.write("snap", "EVENTS", 0xF)
    await env.write("snap", "CTRL", 1)
    await request_reader1(env, new_t0 + 40, 24)
    wrong = await waiting_status(env, 24, new_t0)
    for text in wrong:
        env.log.error(f"waiting for the session at {new_t0}: {text}, expected BUSY, WAIT and REMAIN 24")

    codes_i, codes_q = top_fe.snapshot_codes(played, stream.threshold)
    await finish_reader1(env, codes_i[first + 40:first + 64], codes_q[first + 40:first + 64])
    assert await stream.session_tick() == new_t0
    assert not wrong, f"{len(wrong)} RD1_STATUS readings wrong while the window waited for the session"


@cocotb.test()
async def reader1_waits_for_first_session(tb):
    """A window requested after the first arming and before any sample: RD1_STATUS reads BUSY and WAIT with
    REMAIN the length until the session starts, then the window delivers its samples."""
    env = TopEnv(tb)
    await env.start()
    stream = top_jobs.StreamSetup(env)
    await stream.configure(rate=top_jobs.RATE_20M)
    await stream.start_capture()
    await env.write("snap", "EVENTS", 0xF)
    start = await fe_tick(env) + 1500
    await request_reader1(env, start, 24)
    wrong = await waiting_status(env, 24, start - 1000, polls=2)
    for text in wrong:
        env.log.error(f"waiting for the first session: {text}, expected BUSY, WAIT and REMAIN 24")

    rng = np.random.default_rng(seed() + 52)
    played = model_gen.front_end(model_gen.Stream(rate=model_gen.FS_FE), 2000, rng, bits=2)
    await stream.play_samples(played, name="reader_first_samples.txt")
    await env.cycles(3 * (top_jobs.LEAD_IN + 100))
    t0 = await stream.session_tick()
    offset = start - t0
    assert 0 <= offset <= 2000 - 32, f"window at {start} is not inside the session from {t0}"
    codes_i, codes_q = top_fe.snapshot_codes(played, stream.threshold)
    await finish_reader1(env, codes_i[offset:offset + 24], codes_q[offset:offset + 24])
    assert not wrong, f"{len(wrong)} RD1_STATUS readings wrong while the window waited for the session"

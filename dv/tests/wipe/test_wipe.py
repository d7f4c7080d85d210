"""Carrier wipe unit tests against wipe_ref."""
import cocotb

from mgn_watchdog import watchdog
import wipe_ref as ref
from wipe_env import (REG_BLOCKS_FILLED, REG_BLOCKS_TAKEN, REG_FILL_POS, REG_LAST_EXP,
                      REG_NCO_FREQ_HI, REG_NCO_FREQ_LO, REG_NCO_PHASE_HI, REG_NCO_PHASE_LO,
                      REG_SAT_COUNT, REG_STATUS, REG_WIN_LEN, REG_WIN_TICK_HI, REG_WIN_TICK_LO,
                      SampleSource, WipeEnv, make_cfg)


def spp_for(samples_per_period):
    return round(samples_per_period * 2**24)


def point_rate_for(n_points, samples_per_period):
    return round(n_points / samples_per_period * 2**28)


async def new_env(dut):
    env = WipeEnv(dut, seed=cocotb.RANDOM_SEED)
    await env.start()
    await env.cycles(3)
    return env


@cocotb.test()
@watchdog(20_000)
async def test_code_block_127(dut):
    """127-chip code on 256 points, chip rate below one chip a point."""
    env = await new_env(dut)
    cfg = make_cfg(code_phase=5)
    await env.run_job(cfg)
    assert env.blocks[0]["tags"]["kind"] == 0 and env.blocks[0]["exp"] == ref.CODE_BLOCK_EXP


@cocotb.test()
@watchdog(20_000)
async def test_code_block_255(dut):
    """255-chip code with several generator steps per point and a slow seek."""
    env = await new_env(dut)
    env.seek_cycles = 40
    for chip_rate, log2n in ((round(255 / 256 * 2**28), 8), (round(2.7 * 2**28), 9)):
        cfg = make_cfg(gen_len=254, code_phase=200, chip_rate=chip_rate, log2n=log2n,
                       spp=spp_for(510), point_rate=point_rate_for(1 << log2n, 510), rate=1)
        await env.run_job(cfg)


@cocotb.test()
@watchdog(55_000)
async def test_fold_orders(dut):
    """Coherent pre-filter of order 1, 2, 5 and 20 over two passes."""
    env = await new_env(dut)
    for periods, passes in ((1, 2), (2, 2), (5, 2), (20, 1)):
        cfg = make_cfg(P=periods, passes=passes, spp=spp_for(254.37),
                       point_rate=point_rate_for(256, 254.37), carr_rate=-40000,
                       start_tick=123457)
        await env.run_job(cfg)
    env.log.info("NCO checks passed: %d", env.nco_checks)


@cocotb.test()
@watchdog(49_000)
async def test_planes_and_subs(dut):
    """Bit-edge planes and carrier sub-offsets, in pass, plane, sub order."""
    env = await new_env(dut)
    cfg = make_cfg(P=2, passes=2, planes=3, hoff=2, nsub=3, sub_freq=0xFFF00000,
                   carr_rate=12345, carr_phase=0x9ABCDEF0, spp=spp_for(254.5),
                   point_rate=point_rate_for(256, 254.5))
    await env.run_job(cfg)
    assert len(env.blocks) == 1 + 2 * 3 * 3


@cocotb.test()
@watchdog(55_000)
async def test_point_rates(dut):
    """Resampling below and above one point a sample, with zero words and bank waits."""
    env = await new_env(dut)
    env.reader_gap = 0.0
    for samples_per_period, periods in ((300.25, 2), (1024.5, 1), (240.3, 2), (232.9, 2),
                                        (200.75, 2), (150.5, 2), (128.2, 2), (101.3, 3),
                                        (70.1, 1)):
        env.accept_cycles.clear()
        cfg = make_cfg(P=periods, passes=2, spp=spp_for(samples_per_period),
                       point_rate=point_rate_for(256, samples_per_period), rate=2,
                       start_tick=77)
        await env.run_job(cfg)
        for length, cycles in env.accept_cycles:
            env.log.info("%.2f points a sample: %d samples in %d cycles",
                         256 / samples_per_period, length, cycles)
            if samples_per_period >= 128:
                assert cycles <= length + 2, f"{length} samples took {cycles} cycles"


@cocotb.test()
@watchdog(20_000)
async def test_throughput(dut):
    """One sample a clock near one point a sample when the reader never pauses."""
    env = await new_env(dut)
    env.reader_gap = 0.0
    env.take_delay = (0, 0)
    cfg = make_cfg(P=2, passes=3, log2n=9, gen_len=254, spp=spp_for(510.3),
                   point_rate=point_rate_for(512, 510.3), rate=1)
    await env.run_job(cfg)
    for length, cycles in env.accept_cycles:
        env.log.info("window of %d samples streamed in %d cycles", length, cycles)
        assert cycles <= length + 2, f"window of {length} samples took {cycles} cycles"
    for (_, length, opened), (_, _, following) in zip(env.requests, env.requests[1:]):
        env.log.info("next request %d cycles after a window of %d samples", following - opened,
                     length)
        assert following - opened <= length + 20, "more than 20 cycles between windows"


@cocotb.test()
@watchdog(49_000)
async def test_nco_exact(dut):
    """Large frequency and rate, phase at every window start and end against a running sum."""
    env = await new_env(dut)
    cfg = make_cfg(P=3, passes=3, planes=2, hoff=1, nsub=2, carr_freq=0x7FFFF123,
                   carr_rate=-0x7FFF0000, carr_phase=0xFFFFFFFF, sub_freq=0x01000001,
                   spp=spp_for(254.999), point_rate=point_rate_for(256, 254.999),
                   start_tick=(1 << 47) + 3)
    await env.run_job(cfg)
    windows = len(env.job["requests"])
    assert env.nco_checks == 2 * windows, f"{env.nco_checks} NCO checks for {windows} windows"

    # register readback matches the NCO after the last window
    phase_lo = await env.reg_read(REG_NCO_PHASE_LO)
    phase_hi = await env.reg_read(REG_NCO_PHASE_HI)
    freq_lo = await env.reg_read(REG_NCO_FREQ_LO)
    freq_hi = await env.reg_read(REG_NCO_FREQ_HI)
    last = env.job["requests"][-1]
    assert (phase_hi << 32) | phase_lo == last["end_phase"]
    assert (freq_hi << 32) | freq_lo == last["end_freq"]


@cocotb.test()
@watchdog(110_000)
async def test_normalization_and_saturation(dut):
    """Coherent sums that reach and pass the 16-bit range, and small sums."""
    env = await new_env(dut)
    strong = SampleSource(0, constant=(1, 1))
    cfg = make_cfg(P=20, passes=1, spp=spp_for(1024.25), point_rate=point_rate_for(256, 1024.25),
                   carr_freq=0, carr_rate=0, carr_phase=0x10000000, rate=2)
    job = await env.run_job(cfg, samples=strong)
    saturations = await env.reg_read(REG_SAT_COUNT)
    assert job["sat_expected"] > 0, "case does not saturate"
    assert saturations == job["sat_expected"], f"SAT_COUNT {saturations}, expected {job['sat_expected']}"
    exponent = await env.reg_read(REG_LAST_EXP)
    assert ref.signed(exponent, 6) == job["blocks"][-1]["exp"]
    # a clamped block is halved, so no output part reaches bit 14 and both parts of a
    # sample together stay below full scale through any rotation
    for block in job["blocks"][1:]:
        largest = max(max(abs(re), abs(im)) for re, im in block["out"])
        assert block["exp"] == 1 and largest <= 1 << 14, f"exp {block['exp']}, largest {largest}"

    # one period of a weak signal gives a large shift
    cfg = make_cfg(P=1, passes=2, spp=spp_for(128.5), point_rate=point_rate_for(256, 128.5))
    job = await env.run_job(cfg, samples=SampleSource(5, constant=(0, 2)))
    assert all(block["exp"] < -3 for block in job["blocks"][1:])
    for block in job["blocks"][1:]:
        largest = max(max(abs(re), abs(im)) for re, im in block["out"])
        assert largest.bit_length() == 14, f"largest part {largest} not led by bit 13"


@cocotb.test()
@watchdog(22_000)
async def test_reader_errors(dut):
    """Lapped, no data and gap end the job with the code and no further request."""
    env = await new_env(dut)
    cfg = make_cfg(P=2, passes=3)
    for code, window in ((1, 0), (2, 2), (3, 1)):
        env.err_at = (37, code, window)
        job = await env.start_job(cfg)
        seen = 0
        for _ in range(40000):
            await env.cycles(1)
            value = int(dut.wipe_job_err.value)
            if value:
                assert value == code, f"error code {value}, expected {code}"
                seen += 1
            if seen and int(dut.wipe_idle.value):
                break
        assert seen == 1, f"error pulse seen {seen} times"
        await env.cycles(200)
        assert int(dut.wipe_idle.value) == 1
        assert job["request_index"] == window + 1, "request after the error"
        status = await env.reg_read(REG_STATUS)
        assert (status >> 8) & 3 == code
        env.err_at = None
        assert not env.errors, env.errors[:3]

    # the next job runs normally
    await env.run_job(make_cfg(P=1, passes=2))


@cocotb.test()
@watchdog(20_000)
async def test_abort_mid_block(dut):
    """Abort while the setup runs, while a window streams and while a block is read out."""
    env = await new_env(dut)
    cfg = make_cfg(P=5, passes=2)
    conditions = (
        ("setup", lambda: True),
        ("window", lambda: int(dut.u_fill.window_open_q.value) and int(dut.snap_rd0_valid.value)),
        ("read-out", lambda: int(dut.wipe_out_valid.value) and int(dut.wipe_blk_kind.value)),
    )
    for name, condition in conditions:
        await env.start_job(cfg)
        for _ in range(20000):
            await env.cycles(1)
            if condition():
                break
        assert condition(), f"no {name} to abort"
        assert not env.errors, env.errors[:3]
        window_was_open = int(dut.u_fill.window_open_q.value)
        await env.abort()
        cancels = 0
        for cycle in range(17):
            cancels += int(dut.wipe_rd_cancel.value)
            if int(dut.wipe_idle.value):
                break
            await env.cycles(1)
        assert int(dut.wipe_idle.value), "not idle 16 cycles after the abort"
        assert cancels == window_was_open, f"cancel pulses {cancels}, window open {window_was_open}"
        env.log.info("abort during %s: idle %d cycles after, cancel %d", name, cycle + 1, cancels)

        # a read-out cut by the abort is expected to be short
        await env.cycles(20)
        assert int(dut.wipe_idle.value) and not int(dut.wipe_out_valid.value)
        env.errors.clear()
    await env.run_job(make_cfg(P=2, passes=2, nsub=2))


@cocotb.test()
@watchdog(20_000)
async def test_reset_mid_job(dut):
    """Core reset while a window streams and a block is read out, then a clean job."""
    env = await new_env(dut)
    await env.start_job(make_cfg(P=5, passes=2))
    for _ in range(20000):
        await env.cycles(1)
        if int(dut.u_fill.window_open_q.value) and int(dut.wipe_out_valid.value):
            break
    assert int(dut.wipe_out_valid.value), "no read-out during a window"
    assert not env.errors, env.errors[:3]
    await env.reset_pulse()
    await env.cycles(1)
    assert int(dut.wipe_idle.value) and not int(dut.wipe_out_valid.value)
    assert not int(dut.wipe_rd_ready.value) and not int(dut.wipe_blk_ready.value)
    assert await env.reg_read(REG_STATUS) == 0
    env.errors.clear()
    await env.run_job(make_cfg(P=2, passes=2, planes=2))


@cocotb.test()
@watchdog(76_000)
async def test_late_consumer(dut):
    """Back-to-back blocks with the engine taking them late."""
    env = await new_env(dut)
    env.take_delay = (100, 1500)
    env.reader_gap = 0.05
    cfg = make_cfg(P=1, passes=4, planes=2, hoff=1, nsub=2)
    await env.run_job(cfg)
    filled = await env.reg_read(REG_BLOCKS_FILLED)
    taken = await env.reg_read(REG_BLOCKS_TAKEN)
    assert filled == taken == len(env.job["blocks"])


@cocotb.test()
@watchdog(20_000)
async def test_registers(dut):
    """Read-only window: values, refused writes and holes."""
    env = await new_env(dut)
    cfg = make_cfg(P=1, passes=1, nsub=2)
    await env.run_job(cfg)
    last = env.job["requests"][-1]
    assert await env.reg_read(REG_STATUS) == 0
    assert await env.reg_read(REG_WIN_TICK_LO) == last["tick"] & 0xFFFFFFFF
    assert await env.reg_read(REG_WIN_TICK_HI) == last["tick"] >> 32
    assert await env.reg_read(REG_WIN_LEN) == last["length"]
    position = await env.reg_read(REG_FILL_POS)
    assert position == (1 << 31) | (1 << 24), f"FILL_POS {position:08x}"
    for address in (REG_STATUS, REG_SAT_COUNT, REG_LAST_EXP):
        _, err = await env.reg_access(address, write=True, data=0xFFFFFFFF)
        assert err == 1, f"write to 0x{address:03x} accepted"
    for address in (0x034, 0x100, 0xFFC):
        value, err = await env.reg_access(address)
        assert err == 1 and value == 0, f"hole 0x{address:03x} answered"


@cocotb.test()
@watchdog(210_000)
async def test_full_length(dut):
    """C/A length on 2048 points at 2.046 Msps, and 8192 points at 20.46 Msps."""
    env = await new_env(dut)
    cfg = make_cfg(log2n=11, gen_len=1022, chip_rate=round(1023 / 2048 * 2**28), code_phase=700,
                   spp=spp_for(2046.0007), point_rate=point_rate_for(2048, 2046.0007),
                   carr_freq=0x00A3D70A, carr_rate=-2000)
    await env.run_job(cfg)
    cfg = make_cfg(log2n=13, gen_len=10229, chip_rate=round(10230 / 8192 * 2**28), rate=2,
                   spp=spp_for(20460.01), point_rate=point_rate_for(8192, 20460.01),
                   carr_freq=0xFF5C28F6, carr_rate=3000, start_tick=5)
    await env.run_job(cfg)


@cocotb.test()
@watchdog(150_000)
async def test_segmented_blocks(dut):
    """Segmented job: code blocks of N/2 points per segment, then per-bin data blocks over two segments."""
    env = await new_env(dut)
    segment_samples = 127.3
    cfg = make_cfg(segment=1, segments=3, gen_len=380, chip_rate=round(381 / 384 * 2**28),
                   code_phase=17, spp=spp_for(segment_samples),
                   point_rate=point_rate_for(128, segment_samples), passes=2, planes=2, hoff=1,
                   nrot=2, rot_first=-1, rot_step=2, rot_freq=0x00100000, code_slip=0x00000800,
                   sub_slip=-5000, win_start=2 * 128, win_len=2 * 128, carr_rate=-30000,
                   carr_phase=0x12345678, start_tick=4321)
    await env.run_job(cfg)
    kinds = [block["tags"]["kind"] for block in env.blocks]
    assert len(env.blocks) == 2 * 2 * 3 * (1 + 2 * 2)
    assert kinds.count(0) == 12
    assert all(len(block["out"]) == 128 for block in env.blocks if block["tags"]["kind"] == 0)


@cocotb.test()
@watchdog(150_000)
async def test_segmented_fast_code(dut):
    """Two chips a point, so later code blocks start with the generator steps left over."""
    env = await new_env(dut)
    segment_samples = 255.7
    cfg = make_cfg(segment=1, segments=4, gen_len=1022, chip_rate=round(1023 / 512 * 2**28),
                   code_phase=1000, spp=spp_for(segment_samples), rate=2,
                   point_rate=point_rate_for(128, segment_samples), passes=2, planes=1,
                   nrot=1, rot_first=3, rot_step=1, rot_freq=0x00020000, code_slip=-0x00001000,
                   sub_slip=70000, win_start=0, win_len=4 * 128, start_tick=99)
    await env.run_job(cfg)
    assert len(env.blocks) == 2 * 4 * (1 + 4)


@cocotb.test()
@watchdog(60_000)
async def test_segmented_abort(dut):
    """Abort a segmented job during a later code block and during a data window, then run clean jobs."""
    env = await new_env(dut)
    segment_samples = 127.3
    cfg = make_cfg(segment=1, segments=3, gen_len=380, chip_rate=round(381 / 384 * 2**28),
                   code_phase=5, spp=spp_for(segment_samples),
                   point_rate=point_rate_for(128, segment_samples), passes=1, planes=1, nrot=2,
                   rot_first=0, rot_step=1, rot_freq=0x00080000, win_start=0, win_len=128)
    conditions = (
        ("code block of segment 1",
         lambda: int(dut.u_fill.fl_state_q.value) == 5 and int(dut.u_fill.blk_seg_q.value) == 1),
        ("window", lambda: int(dut.u_fill.window_open_q.value) and int(dut.snap_rd0_valid.value)),
    )
    for name, condition in conditions:
        await env.start_job(cfg)
        for _ in range(30000):
            await env.cycles(1)
            if condition():
                break
        assert condition(), f"no {name} to abort"
        assert not env.errors, env.errors[:3]
        await env.abort()
        for _ in range(17):
            if int(dut.wipe_idle.value):
                break
            await env.cycles(1)
        assert int(dut.wipe_idle.value), f"not idle 16 cycles after the abort during the {name}"
        await env.cycles(20)
        env.errors.clear()
    await env.run_job(make_cfg(P=2, passes=1))
    await env.run_job(cfg)


@cocotb.test()
@watchdog(60_000)
async def test_zero_slots(dut):
    """Both L2C codes on one code block: every chip, CM with the CL slots at zero, and CL alone."""
    env = await new_env(dut)
    for keep in (0, 1, 2):
        cfg = make_cfg(gen_mode=2, slot_keep=keep, gen_len=126, code_phase=100,
                       chip_rate=round(254 / 256 * 2**28), l2c_sel=0)
        await env.run_job(cfg)
        code_out = env.blocks[-2]["out"]
        zeros = sum(1 for value in code_out if value == (0, 0))
        if keep == 0:
            assert zeros == 0, "a zero point without a dropped slot"
        else:
            assert 100 <= zeros <= 156, f"{zeros} zero points with SLOT_KEEP {keep}"
        assert env.generator_commands == dict(load=1, restore=0, mark=0)


@cocotb.test()
@watchdog(400_000)
async def test_code_planes(dut):
    """Code planes: planes run on through the code end, the end of plane 0 is bookmarked and every
    later pass restores it."""
    env = await new_env(dut)
    segment_samples = 127.3
    jobs = (
        # both codes, CL kept, almost two positions a point, starting near the end of the code
        dict(gen_mode=2, slot_keep=2, gen_len=300, code_phase=280,
             chip_rate=round(1.9371 * 2**28), segments=3, planes=3, passes=3),
        # one code, a chip rate below one chip a point, a single plane
        dict(gen_mode=1, slot_keep=0, gen_len=250, code_phase=200,
             chip_rate=round(0.7713 * 2**28), segments=2, planes=1, passes=3),
    )
    for fields in jobs:
        cfg = make_cfg(segment=1, code_planes=1, hoff=0, spp=spp_for(segment_samples),
                       point_rate=point_rate_for(128, segment_samples), nrot=1, rot_first=0,
                       rot_step=0, rot_freq=0x00100000, win_start=128, win_len=128,
                       carr_rate=-3000, start_tick=777, **fields)
        await env.run_job(cfg, limit=300000)
        passes, planes, segments = cfg["passes"], cfg["planes"], cfg["segments"]
        assert env.generator_commands == dict(load=1, restore=passes - 1, mark=passes), (
            f"generator commands {env.generator_commands}")
        code_blocks = [block for block in env.blocks[-passes * planes * segments * 2:]
                       if block["tags"]["kind"] == 0]
        assert len(code_blocks) == passes * planes * segments
        # the replica must cross the end of the code inside the job
        first = ref.first_position(cfg)
        last_point = (passes + planes - 1) * segments * 128
        assert first + ((last_point * cfg["chip_rate"]) >> 28) > 2 * len(env.job["code"])


def sign_changes(cfg):
    """Sub-chip phases where the reference subcarrier sign differs from the phase before."""
    return {phi for phi in range(256)
            if ref.subcarrier_sign(cfg, phi) != ref.subcarrier_sign(cfg, (phi - 1) % 256)}


def check_phases_seen(cfg, points):
    """The block's points must include every sign change of its subcarrier."""
    seen = {ref.subcarrier_phi(cfg, g) for g in points}
    missing = sign_changes(cfg) - seen
    assert not missing, f"K = {cfg['boc_k']}, cosine {cfg['boc_cos']}: no point at phi {sorted(missing)}"


@cocotb.test()
@watchdog(60_000)
async def test_subcarrier_code_blocks(dut):
    """BOC(1,1) sine and cosine at a quarter chip a point, and K = 12 over every sub-chip phase."""
    env = await new_env(dut)
    quarter = 1 << 26
    # BOC(1,1) from the subcarrier rule: sine +1 on phi 0 to 127, cosine -1 on 64 to 191
    boc11 = {0: (1, 1), 64: (1, -1), 128: (-1, -1), 192: (-1, 1)}
    for cosine in (0, 1):
        cfg = make_cfg(gen_mode=3, gen_len=4091, code_phase=4050, chip_rate=quarter, boc_k=2,
                       boc_cos=cosine, rate=2, spp=spp_for(1023.3),
                       point_rate=point_rate_for(256, 1023.3))
        await env.run_job(cfg)
        code = env.job["code"]
        block = env.blocks[-2]["out"]
        check_phases_seen(cfg, range(256))
        for k, (re, im) in enumerate(block):
            phi = ref.subcarrier_phi(cfg, k)
            chip = -1 if code[(cfg["code_phase"] + k // 4) % len(code)] else 1
            want = chip * boc11[phi][cosine] * ref.CODE_AMPLITUDE
            assert (re, im) == (want, 0), f"cosine {cosine}, point {k} at phi {phi}: {re}"

    # K = 12 at a quarter chip a point (a rate that the push check refuses), then at 1/256 chip
    # a point with a small excess, so that every sub-chip phase occurs on 512 points
    for fields in (dict(chip_rate=quarter, boc_cos=0, log2n=8),
                   dict(chip_rate=(1 << 20) + 4099, boc_cos=0, log2n=9),
                   dict(chip_rate=(1 << 20) + 4099, boc_cos=1, log2n=9)):
        n_points = 1 << fields["log2n"]
        cfg = make_cfg(gen_mode=3, gen_len=1022, code_phase=1020, boc_k=12, rate=2,
                       spp=spp_for(1023.3), point_rate=point_rate_for(n_points, 1023.3), **fields)
        await env.run_job(cfg)
        if fields["chip_rate"] != quarter:
            check_phases_seen(cfg, range(n_points))
        signs = [ref.subcarrier_sign(cfg, ref.subcarrier_phi(cfg, k)) for k in range(n_points)]
        flips = signs.count(-1)
        assert 0 < flips < n_points, f"{flips} of {n_points} points with a negative subcarrier"


@cocotb.test()
@watchdog(400_000)
async def test_subcarrier_code_planes(dut):
    """BOC(1,1) on a memory code in a code-plane job: each point takes the sub-chip phase of its
    own g through later segments, planes and a bookmark restore, with one step a point at most."""
    env = await new_env(dut)
    segment_samples = 127.3
    for cosine in (0, 1):
        cfg = make_cfg(segment=1, code_planes=1, hoff=0, gen_mode=3, gen_len=150, code_phase=120,
                       chip_rate=round(0.2371 * 2**28), boc_k=2, boc_cos=cosine, segments=2,
                       planes=3, passes=2, spp=spp_for(segment_samples),
                       point_rate=point_rate_for(128, segment_samples), nrot=1, rot_first=0,
                       rot_step=0, rot_freq=0x00100000, win_start=128, win_len=128,
                       carr_rate=-3000, start_tick=777)
        await env.run_job(cfg, limit=300000)
        assert env.generator_commands == dict(load=1, restore=1, mark=2), (
            f"generator commands {env.generator_commands}")
        last_point = (cfg["passes"] + cfg["planes"] - 1) * cfg["segments"] * 128
        check_phases_seen(cfg, range(last_point))
        first = ref.first_position(cfg)
        assert first + ((last_point * cfg["chip_rate"]) >> 28) > len(env.job["code"])

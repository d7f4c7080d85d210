"""Code generator bench: standard codes from their interface specifications, every mode, seek,
overlays, slots, the bookmark and the register window."""
import os
import random

import cocotb
from cocotb.clock import Clock
import cocotb.utils
from cocotb.triggers import FallingEdge, RisingEdge, Timer, with_timeout

from mgn_watchdog import wait_until, watchdog
import regbus
from cgen_ref import (CA_FIRST_CHIPS_OCTAL, CA_G1_TAPS, CA_G2_TAPS, L2C_POLY, L2C_STATES, L5_NH10,
                      L5_NH20, L5_XA_TAPS, L5_XB_INIT, L5_XB_TAPS, GenRef, ca_code, fib_state_from_chips,
                      l2c_code, l5_code, tap_mask)

CLOCK_PS = 16290
DW_GEN_CTRL = 16

REG_STATUS = 0x000
REG_CHIP = 0x004
REG_G1_STATE = 0x008
REG_G2_STATE = 0x00C
REG_L2C_SEL = 0x010


def gen_ctrl(mode, g1_len, g2_len, ovl_len=0, ovl_en=0, slot_keep=0):
    return mode | (g1_len << 4) | (g2_len << 9) | (ovl_len << 14) | (ovl_en << 19) | (slot_keep << 20)


def descriptor(cfg):
    words = [0] * 32
    words[DW_GEN_CTRL] = gen_ctrl(cfg["mode"], cfg["g1_len"], cfg["g2_len"], cfg.get("ovl_len", 0),
                                  cfg.get("ovl_en", 0), cfg.get("slot_keep", 0))
    words[17] = cfg["code_last"]
    words[18] = cfg["g1_taps"]
    words[19] = cfg["g1_init"]
    words[20] = cfg.get("g2_taps", 0)
    words[21] = cfg.get("g2_init", 0)
    words[22] = cfg.get("g1_reset", 0)
    words[23] = cfg.get("overlay", 0)
    # unrelated words get noise so the unit must pick its own fields
    rng = random.Random(cfg["code_last"])
    for index in list(range(0, 16)) + list(range(24, 32)):
        words[index] = rng.getrandbits(32)
    value = 0
    for index, word in enumerate(words):
        value |= word << (32 * index)
    return value


def ref_from(cfg, l2c_sel=0):
    return GenRef(mode=cfg["mode"], l2c_sel=l2c_sel, g1_len=cfg["g1_len"], g2_len=cfg["g2_len"],
                  g1_taps=cfg["g1_taps"], g1_init=cfg["g1_init"], g2_taps=cfg.get("g2_taps", 0),
                  g2_init=cfg.get("g2_init", 0), code_last=cfg["code_last"],
                  g1_reset=cfg.get("g1_reset", 0), ovl_en=cfg.get("ovl_en", 0),
                  ovl_len=cfg.get("ovl_len", 0), overlay=cfg.get("overlay", 0))


class Bench(regbus.FallingEdgeRegisters):
    unit = "cgen"

    def __init__(self, dut):
        self.dut = dut

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_core, CLOCK_PS, unit="ps").start())
        for name in ("ctl_rb_req", "ctl_rb_write", "ctl_rb_addr", "ctl_rb_wdata", "ctl_job_start",
                     "ctl_job_desc", "ctl_job_abort", "wipe_gen_load", "wipe_gen_chip",
                     "wipe_gen_step", "wipe_gen_mark", "wipe_gen_restore", "trk_mem_req",
                     "trk_mem_addr", "trk_mem_seek", "trk_mem_age"):
            getattr(dut, name).value = 0
        dut.core_rst_n.value = 0
        await Timer(40, unit="ns")
        await FallingEdge(dut.clk_core)
        dut.core_rst_n.value = 1
        await FallingEdge(dut.clk_core)

    async def job(self, cfg, l2c_sel=0):
        await self.reg_write(REG_L2C_SEL, l2c_sel)
        dut = self.dut
        dut.ctl_job_desc.value = descriptor(cfg)
        dut.ctl_job_start.value = 1
        await FallingEdge(dut.clk_core)
        dut.ctl_job_start.value = 0
        await FallingEdge(dut.clk_core)
        assert int(dut.cgen_acq_ready.value) == 0

    async def load(self, target, check_latency=True, limit=None):
        """Load and seek; returns the number of falling edges until ready."""
        dut = self.dut
        dut.wipe_gen_chip.value = target
        dut.wipe_gen_load.value = 1
        await FallingEdge(dut.clk_core)
        dut.wipe_gen_load.value = 0
        edges = 1
        if limit is None or limit < 64:
            # a seek to chip t is ready after t + 2 cycles, so a target plus a margin bounds it
            bound = (target + 61 if limit is None else limit) + 3
            edges += await wait_until(dut.clk_core, lambda: int(dut.cgen_acq_ready.value), bound,
                                      "cgen_acq_ready after the load", rising=False)
        else:
            await with_timeout(RisingEdge(dut.cgen_acq_ready), (limit + 8) * CLOCK_PS, "ps")
            await FallingEdge(dut.clk_core)
            edges = None
        return edges

    async def chips(self, count, beside="cgen_acq_ovl"):
        """Read the current chip and step, count times; returns the chips and the values of a second output
        (the overlay unless named)."""
        dut = self.dut
        chips = []
        others = []
        dut.wipe_gen_step.value = 1
        for _ in range(count):
            assert int(dut.cgen_acq_ready.value) == 1
            chips.append(int(dut.cgen_acq_chip.value))
            others.append(int(getattr(dut, beside).value))
            await FallingEdge(dut.clk_core)
        dut.wipe_gen_step.value = 0
        return chips, others

    async def chips_and_slots(self, count):
        return await self.chips(count, beside="cgen_acq_slot")

    async def pulse(self, name):
        """One-cycle pulse on a bookmark input; returns ready in the two cycles after it."""
        dut = self.dut
        getattr(dut, name).value = 1
        await FallingEdge(dut.clk_core)
        getattr(dut, name).value = 0
        first = int(dut.cgen_acq_ready.value)
        await FallingEdge(dut.clk_core)
        return first, int(dut.cgen_acq_ready.value)

    async def timed_load(self, target, limit):
        """Load and seek, counted from the load cycle by simulation time; returns cycles to ready."""
        dut = self.dut
        dut.wipe_gen_chip.value = target
        dut.wipe_gen_load.value = 1
        start = cocotb.utils.get_sim_time(unit="ps")
        await FallingEdge(dut.clk_core)
        dut.wipe_gen_load.value = 0
        if not int(dut.cgen_acq_ready.value):
            await with_timeout(RisingEdge(dut.cgen_acq_ready), (limit + 8) * CLOCK_PS, "ps")
            await FallingEdge(dut.clk_core)
        return (cocotb.utils.get_sim_time(unit="ps") - start) // CLOCK_PS


def ca_config(prn):
    first_chips = CA_FIRST_CHIPS_OCTAL[prn - 1]
    # complement of the first ten C/A chips, chip 0 in stage 10 (bit 9)
    g2_init = (~first_chips) & 0x3FF
    return dict(mode=0, g1_len=10, g2_len=10, code_last=1022, g1_taps=tap_mask(CA_G1_TAPS),
                g1_init=0x3FF, g2_taps=tap_mask(CA_G2_TAPS), g2_init=g2_init)


@cocotb.test()
@watchdog(22_000)
async def ca_codes(dut):
    """C/A PRNs programmed through G2 initial states match the G2 phase-selector definition."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
    prns = [1, 32] + rng.sample(range(2, 32), 3)
    for prn in prns:
        cfg = ca_config(prn)
        await bench.job(cfg)
        edges = await bench.load(0)
        assert edges == 2, f"seek to chip 0 took {edges} cycles"
        chips, _ = await bench.chips(1023 + 40)
        expected = ca_code(prn)
        assert chips[:1023] == expected, f"PRN {prn} differs from IS-GPS-200 at chip " \
            f"{next(i for i in range(1023) if chips[i] != expected[i])}"
        assert chips[1023:] == expected[:40], f"PRN {prn} did not restart at 1023 chips"
    assert ca_config(1)["g2_init"] == 0x0DF


@cocotb.test()
@watchdog(130_000)
async def l5_codes(dut):
    """L5 I5 and Q5 with the XA short cycle at 8190 chips match XA XOR XB from IS-GPS-705."""
    bench = Bench(dut)
    await bench.start()
    for prn, component in ((1, "I5"), (1, "Q5"), (32, "I5")):
        xb_string = L5_XB_INIT[component][prn]
        overlay_bits = L5_NH10 if component == "I5" else L5_NH20
        overlay = sum(bit << index for index, bit in enumerate(overlay_bits))
        cfg = dict(mode=0, g1_len=13, g2_len=13, code_last=10229, g1_taps=tap_mask(L5_XA_TAPS),
                   g1_init=0x1FFF, g2_taps=tap_mask(L5_XB_TAPS), g2_init=int(xb_string[::-1], 2),
                   g1_reset=8190, ovl_en=1, ovl_len=len(overlay_bits), overlay=overlay)
        await bench.job(cfg)
        await bench.load(0)
        chips, ovls = await bench.chips(10230 + 30)
        expected = l5_code(xb_string)
        mismatch = [i for i in range(10230) if chips[i] != expected[i]]
        assert not mismatch, f"{component} PRN {prn} differs at chip {mismatch[0]}"
        assert chips[10230:] == expected[:30]
        assert set(ovls[:10230]) == {overlay_bits[0]}
        assert set(ovls[10230:]) == {overlay_bits[1]}


@cocotb.test()
@watchdog(130_000)
async def l2c_multiplex(dut):
    """CM/CL chip multiplex around the CM reload, and CM-only and CL-only selections."""
    bench = Bench(dut)
    await bench.start()
    prn = 1
    cm_init, cl_init = L2C_STATES[prn - 1][0], L2C_STATES[prn - 1][1]
    cm = l2c_code(cm_init, 10230 + 40)
    cl_head = l2c_code(cl_init, 20500)
    cfg = dict(mode=2, g1_len=27, g2_len=27, code_last=767249, g1_taps=tap_mask(L2C_POLY),
               g1_init=fib_state_from_chips(cm[:27]), g2_taps=tap_mask(L2C_POLY),
               g2_init=fib_state_from_chips(cl_head[:27]), g1_reset=10230)

    # both codes, across the CM reload
    await bench.job(cfg, l2c_sel=0)
    await bench.load(10220)
    chips, _ = await bench.chips(40)
    expected = []
    for index in range(10220, 10240):
        expected += [cm[index % 10230], cl_head[index]]
    assert chips == expected, "CM/CL multiplex wrong around the CM reload"
    slot_register = await bench.reg_read(REG_CHIP)
    assert slot_register & 0xFFFFF == 10240 and (slot_register >> 20) & 1 == 0

    # each code alone keeps the same index
    for sel, code in ((1, [cm[i % 10230] for i in range(20500)]), (2, cl_head)):
        await bench.job(cfg, l2c_sel=sel)
        await bench.load(10225)
        chips, _ = await bench.chips(20)
        assert chips == code[10225:10245], f"L2C_SEL {sel} wrong"
        status = await bench.reg_read(REG_STATUS)
        assert (status >> 6) & 3 == sel


@cocotb.test()
@watchdog(3_100_000)
async def cl_rollover(dut):
    """Both codes across the CL period end at 767,250 chips, after a long seek."""
    bench = Bench(dut)
    await bench.start()
    prn = 5
    cm_init, cl_init, cm_end, cl_end = L2C_STATES[prn - 1]
    cm = l2c_code(cm_init, 10230, end_state=cm_end)
    cl = l2c_code(cl_init, 767250, end_state=cl_end)
    cfg = dict(mode=2, g1_len=27, g2_len=27, code_last=767249, g1_taps=tap_mask(L2C_POLY),
               g1_init=fib_state_from_chips(cm[:27]), g2_taps=tap_mask(L2C_POLY),
               g2_init=fib_state_from_chips(cl[:27]), g1_reset=10230)
    await bench.job(cfg, l2c_sel=0)
    target = 767250 - 12
    await bench.load(target, limit=target + 2)
    chips, _ = await bench.chips(48)
    expected = []
    for index in range(target, target + 24):
        expected += [cm[index % 10230], cl[index % 767250]]
    assert chips == expected, "CM/CL wrong across the CL rollover"
    chip_register = await bench.reg_read(REG_CHIP)
    assert chip_register & 0xFFFFF == 12


@cocotb.test()
@watchdog(20_000)
async def short_codes(dut):
    """127- and 255-chip maximal-length codes in G1-alone mode, and a G1 short cycle."""
    bench = Bench(dut)
    await bench.start()
    for stages, taps in ((7, (6, 7)), (8, (4, 5, 6, 8))):
        length = (1 << stages) - 1
        cfg = dict(mode=1, g1_len=stages, g2_len=5, code_last=length - 1, g1_taps=tap_mask(taps),
                   g1_init=(1 << stages) - 1, g2_taps=0x1F, g2_init=0x15)
        await bench.job(cfg)
        await bench.load(0)
        chips, _ = await bench.chips(2 * length)
        expected = ref_from(cfg).sequence(0, 2 * length)
        assert chips == expected
        # a maximal-length sequence has 2^(L-1) ones and never repeats early
        assert sum(chips[:length]) == 1 << (stages - 1)
        assert all(chips[:length] != chips[shift:shift + length] for shift in range(1, length))

    cfg = dict(mode=0, g1_len=7, g2_len=8, code_last=300, g1_taps=tap_mask((6, 7)), g1_init=0x55,
               g2_taps=tap_mask((4, 5, 6, 8)), g2_init=0x3C, g1_reset=100)
    await bench.job(cfg)
    await bench.load(0)
    chips, _ = await bench.chips(700)
    assert chips == ref_from(cfg).sequence(0, 700), "G1 short cycle wrong"


@cocotb.test()
@watchdog(20_000)
async def overlays(dut):
    """Overlay bits per code period, the overlay length wrap, and the disabled cases."""
    bench = Bench(dut)
    await bench.start()
    base = dict(mode=1, g1_len=5, g2_len=5, code_last=30, g1_taps=tap_mask((3, 5)), g1_init=0x1F)
    for ovl_en, ovl_len, overlay in ((1, 5, 0b10110), (1, 20, 0xA5C3B), (1, 1, 1), (0, 5, 0b11111),
                                     (1, 0, 0xFFFFF)):
        cfg = dict(base, ovl_en=ovl_en, ovl_len=ovl_len, overlay=overlay)
        await bench.job(cfg)
        await bench.load(0)
        periods = 23
        chips, ovls = await bench.chips(31 * periods)
        for period in range(periods):
            if ovl_en and ovl_len:
                bit = (overlay >> (period % ovl_len)) & 1
            else:
                bit = 0
            assert set(ovls[31 * period:31 * (period + 1)]) == {bit}, \
                f"overlay {overlay:#x} length {ovl_len} period {period}"
        assert chips == ref_from(cfg).sequence(0, 31 * periods)


@cocotb.test()
@watchdog(28_000)
async def seeks(dut):
    """Random registers and lengths, random seek targets, the ready latency and a target past the end."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")) + 100)
    for _ in range(3):
        g1_len = rng.randint(3, 27)
        g2_len = rng.randint(3, 27)
        cfg = dict(mode=rng.choice([0, 1, 2]), g1_len=g1_len, g2_len=g2_len,
                   code_last=rng.randint(200, 900), g1_taps=rng.getrandbits(27) | (1 << (g1_len - 1)),
                   g1_init=rng.getrandbits(27) | 1, g2_taps=rng.getrandbits(27) | (1 << (g2_len - 1)),
                   g2_init=rng.getrandbits(27) | 1, g1_reset=rng.choice([0, rng.randint(2, 150)]),
                   ovl_en=1, ovl_len=rng.randint(1, 20), overlay=rng.getrandbits(20))
        l2c_sel = rng.randint(0, 3)
        await bench.job(cfg, l2c_sel=l2c_sel)
        ref = ref_from(cfg, l2c_sel)
        for _ in range(5):
            target = rng.randint(0, cfg["code_last"])
            edges = await bench.load(target)
            assert edges == target + 2, f"seek to {target} took {edges} cycles"
            chips, ovls = await bench.chips(60)
            expected_chips, expected_ovls = ref.run_from(target, 60)
            assert chips == expected_chips, f"mode {cfg['mode']} sel {l2c_sel} seek {target}"
            assert ovls == expected_ovls
        edges = await bench.load(cfg["code_last"] + 5)
        assert edges == 2, "a target past the code should seek to chip 0"
        chips, _ = await bench.chips(10)
        assert chips == ref.run_from(0, 10)[0]


@cocotb.test()
@watchdog(20_000)
async def registers_and_abort(dut):
    """Register window contents and errors, abort and job start during a seek, steps while not ready."""
    bench = Bench(dut)
    await bench.start()
    assert await bench.reg_read(REG_STATUS) == 0
    cfg = ca_config(1)
    await bench.job(cfg, l2c_sel=2)
    assert await bench.reg_read(REG_L2C_SEL) == 2
    status = await bench.reg_read(REG_STATUS)
    assert status == (1 << 2) | (0 << 4) | (2 << 6), f"status {status:#x}"

    # steps before any load change nothing
    dut.wipe_gen_step.value = 1
    for _ in range(5):
        await FallingEdge(dut.clk_core)
    dut.wipe_gen_step.value = 0
    assert (await bench.reg_read(REG_CHIP)) & 0xFFFFF == 0

    await bench.load(100)
    chip_register = await bench.reg_read(REG_CHIP)
    expected = ca_code(1)
    assert chip_register & 0xFFFFF == 100
    assert (chip_register >> 21) & 1 == expected[100]
    g1_state = await bench.reg_read(REG_G1_STATE)
    assert g1_state == GenRef.fib_run(tap_mask(CA_G1_TAPS), 0x3FF, 10, 100)

    # errors: write to a read-only register, unmapped offsets
    for addr, write in ((REG_STATUS, True), (REG_CHIP, True), (0x018, False), (0xFFC, True)):
        data, err = await bench.reg_access(addr, write, 0xFFFFFFFF)
        assert err == 1 and data == 0, f"offset {addr:#x} write {write} not refused"

    # abort in mid-seek
    dut.wipe_gen_chip.value = 900
    dut.wipe_gen_load.value = 1
    await FallingEdge(dut.clk_core)
    dut.wipe_gen_load.value = 0
    for _ in range(20):
        await FallingEdge(dut.clk_core)
    assert int(dut.cgen_idle.value) == 0
    dut.ctl_job_abort.value = 1
    await FallingEdge(dut.clk_core)
    dut.ctl_job_abort.value = 0
    await FallingEdge(dut.clk_core)
    assert int(dut.cgen_idle.value) == 1 and int(dut.cgen_acq_ready.value) == 0
    for _ in range(1000):
        await FallingEdge(dut.clk_core)
    assert int(dut.cgen_acq_ready.value) == 0

    # a load during a seek restarts it, and the new target wins
    dut.wipe_gen_chip.value = 500
    dut.wipe_gen_load.value = 1
    await FallingEdge(dut.clk_core)
    dut.wipe_gen_load.value = 0
    for _ in range(10):
        await FallingEdge(dut.clk_core)
    edges = await bench.load(40)
    assert edges == 42
    chips, _ = await bench.chips(30)
    assert chips == expected[40:70]


@cocotb.test()
@watchdog(20_000)
async def reset_in_seek(dut):
    """Core reset in mid-seek, an access in the first cycle after, then a normal job."""
    bench = Bench(dut)
    await bench.start()
    cfg = ca_config(7)
    await bench.job(cfg, l2c_sel=1)
    dut.wipe_gen_chip.value = 1000
    dut.wipe_gen_load.value = 1
    await FallingEdge(dut.clk_core)
    dut.wipe_gen_load.value = 0
    for _ in range(300):
        await FallingEdge(dut.clk_core)
    dut.core_rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk_core)
    assert int(dut.cgen_acq_ready.value) == 0 and int(dut.cgen_idle.value) == 1
    assert int(dut.cgen_rb_ack.value) == 0
    dut.core_rst_n.value = 1
    data, err = await bench.reg_access(REG_STATUS, False)
    assert err == 0 and data == 0, f"status {data:#x} after reset"
    assert await bench.reg_read(REG_L2C_SEL) == 0
    assert await bench.reg_read(REG_CHIP) == 0

    await bench.job(cfg)
    await bench.load(500)
    chips, _ = await bench.chips(100)
    assert chips == ca_code(7)[500:600]


def l2c_config(prn, cl_count, end_states=False):
    cm_init, cl_init, cm_end, cl_end = L2C_STATES[prn - 1]
    cm = l2c_code(cm_init, 10230, end_state=cm_end if end_states else None)
    cl = l2c_code(cl_init, cl_count, end_state=cl_end if end_states else None)
    cfg = dict(mode=2, g1_len=27, g2_len=27, code_last=767249, g1_taps=tap_mask(L2C_POLY),
               g1_init=fib_state_from_chips(cm[:27]), g2_taps=tap_mask(L2C_POLY),
               g2_init=fib_state_from_chips(cl[:27]), g1_reset=10230)
    return cfg, cm, cl


def l2c_both(cm, cl, first_index, pairs):
    """Chips and slots of both codes from chip index first_index, CL wrapping at 767,250."""
    chips = []
    for index in range(first_index, first_index + pairs):
        chips += [cm[index % 10230], cl[index % 767250]]
    return chips, [0, 1] * pairs


@cocotb.test()
@watchdog(150_000)
async def slots_and_keep(dut):
    """The slot output in every mode, and SLOT_KEEP forcing both codes over the L2C_SEL register."""
    bench = Bench(dut)
    await bench.start()
    cfg, cm, cl = l2c_config(2, 10300)

    for keep in (0, 1, 2):
        cfg["slot_keep"] = keep
        await bench.job(cfg, l2c_sel=1)
        status = await bench.reg_read(REG_STATUS)
        assert (status >> 8) & 3 == keep, f"STATUS SLOT_KEEP {status:#x}"
        assert (status >> 6) & 3 == (1 if keep == 0 else 0), f"STATUS L2C_SEL {status:#x}"
        edges = await bench.load(10210)
        assert edges == 10212, f"seek with SLOT_KEEP {keep} took {edges} cycles"
        chips, slots = await bench.chips_and_slots(40)
        if keep == 0:
            assert chips == [cm[i % 10230] for i in range(10210, 10250)], "CM-only chips"
            assert slots == [0] * 40, "slot set outside both codes"
        else:
            expected_chips, expected_slots = l2c_both(cm, cl, 10210, 20)
            assert chips == expected_chips, f"both codes wrong with SLOT_KEEP {keep}"
            assert slots == expected_slots, f"slots wrong with SLOT_KEEP {keep}"

    # a job that leaves the generator in a CL slot, then a CL-only job before its load
    chips, slots = await bench.chips_and_slots(1)
    assert slots == [0] and int(dut.cgen_acq_slot.value) == 1
    cfg["slot_keep"] = 0
    await bench.job(cfg, l2c_sel=2)
    assert int(dut.cgen_acq_slot.value) == 0, "slot of the last job shown before the load"
    assert (await bench.reg_read(REG_CHIP) >> 20) & 1 == 0

    # the register selection alone, and the other modes, keep the slot at 0
    for sel in (0, 2):
        await bench.job(cfg, l2c_sel=sel)
        await bench.load(5)
        chips, slots = await bench.chips_and_slots(20)
        if sel == 0:
            assert (chips, slots) == l2c_both(cm, cl, 5, 10)
        else:
            assert chips == cl[5:25] and slots == [0] * 20
    await bench.job(ca_config(3), l2c_sel=0)
    await bench.load(17)
    chips, slots = await bench.chips_and_slots(30)
    assert chips == ca_code(3)[17:47] and slots == [0] * 30, "C/A with a slot"


@cocotb.test()
@watchdog(40_000)
async def bookmark_short(dut):
    """Mark and restore on random short codes with both L2C codes and in the other modes."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")) + 300)
    for trial in range(4):
        g1_len = rng.randint(5, 27)
        g2_len = rng.randint(5, 27)
        mode = 2 if trial < 2 else rng.choice([0, 1])
        cfg = dict(mode=mode, g1_len=g1_len, g2_len=g2_len, code_last=rng.randint(60, 200),
                   g1_taps=rng.getrandbits(27) | (1 << (g1_len - 1)), g1_init=rng.getrandbits(27) | 1,
                   g2_taps=rng.getrandbits(27) | (1 << (g2_len - 1)), g2_init=rng.getrandbits(27) | 1,
                   g1_reset=rng.choice([0, rng.randint(20, 50)]), ovl_en=1, ovl_len=rng.randint(2, 20),
                   overlay=rng.getrandbits(20), slot_keep=rng.choice([1, 2]) if mode == 2 else 0)
        await bench.job(cfg, l2c_sel=3)
        ref = ref_from(cfg, 0 if mode == 2 else 3)
        target = rng.randint(0, cfg["code_last"])
        assert await bench.load(target) == target + 2
        before = rng.randint(0, 150)
        after = rng.randint(200, 500)
        expected = ref.run_from(target, before + after)[0]
        chips, _ = await bench.chips(before)
        assert chips == expected[:before]
        assert await bench.pulse("wipe_gen_mark") == (1, 1), "mark changed ready"
        chips, _ = await bench.chips(after)
        assert chips == expected[before:], f"run-on after the mark, trial {trial}"
        assert await bench.pulse("wipe_gen_restore") == (0, 1), "restore ready timing"
        chips, _ = await bench.chips(after)
        assert chips == expected[before:], f"chips after the restore, trial {trial}"
        assert await bench.pulse("wipe_gen_restore") == (0, 1)
        chips, _ = await bench.chips(10)
        assert chips == expected[before:before + 10], "second restore"


@cocotb.test()
@watchdog(3_100_000)
async def bookmark_cl_rollover(dut):
    """Seek cycles with both codes, then mark, run on through the CL rollover and restore."""
    bench = Bench(dut)
    await bench.start()
    cfg, cm, cl = l2c_config(4, 767250, end_states=True)
    cfg["slot_keep"] = 1
    await bench.job(cfg, l2c_sel=2)

    # the time-measured count agrees with the edge count on a short seek
    assert await bench.timed_load(300, 310) == 302
    assert await bench.load(300) == 302

    target = 767250 - 45
    cycles = await bench.timed_load(target, target + 2)
    assert cycles == target + 2, f"seek to {target} took {cycles} cycles"
    chips, slots = await bench.chips_and_slots(30)
    assert (chips, slots) == l2c_both(cm, cl, target, 15)

    mark_index = target + 15
    assert await bench.pulse("wipe_gen_mark") == (1, 1)
    expected = l2c_both(cm, cl, mark_index, 60)
    chips, slots = await bench.chips_and_slots(120)
    assert (chips, slots) == expected, "run-on through the CL rollover"
    chip_register = await bench.reg_read(REG_CHIP)
    assert chip_register & 0xFFFFF == (mark_index + 60) % 767250

    assert await bench.pulse("wipe_gen_restore") == (0, 1)
    chip_register = await bench.reg_read(REG_CHIP)
    assert chip_register & 0xFFFFF == mark_index and (chip_register >> 20) & 1 == 0
    chips, slots = await bench.chips_and_slots(120)
    assert (chips, slots) == expected, "run-on after the restore"

    # a mark in a CL slot comes back in that slot
    chips, _ = await bench.chips_and_slots(1)
    assert await bench.pulse("wipe_gen_mark") == (1, 1)
    index_now = (mark_index + 60) % 767250
    assert await bench.pulse("wipe_gen_restore") == (0, 1)
    chip_register = await bench.reg_read(REG_CHIP)
    assert chip_register & 0xFFFFF == index_now and (chip_register >> 20) & 1 == 1
    chips, slots = await bench.chips_and_slots(5)
    assert chips == [cl[index_now], cm[(index_now + 1) % 10230], cl[index_now + 1],
                     cm[(index_now + 2) % 10230], cl[index_now + 2]]
    assert slots == [1, 0, 1, 0, 1]

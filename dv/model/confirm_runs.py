#!/usr/bin/env python3
"""GPCDD and tone-excision targets on the bit-accurate model: layers, loss, acceptance cases 2 and 5.

Case 2 is judged with one GPCDD job of 1,000 passes of 1 ms and M = 16 on one rotation bin split
into three sub-offsets 333 Hz apart, with candidates on the 21 points around the signal in each
sub-offset and one far cell. The fine frequency is the sub-offset's carrier plus kf x 62.5 Hz, judged
to within 1/(M T) = 62.5 Hz. We keep P = 1 because data bits give lag products across a bit edge a
random sign, so folding loses more in the lag sums than it gains per block, and 20 ms blocks would
need finer bins than eight sub-offsets place over +-400 Hz. Sub-offsets rather than 1 kHz bins keep
every candidate where the signal can be and the residual carrier loss below 0.4 dB.
"""
import argparse
import dataclasses
import multiprocessing
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from mgn_model import cgen, codes, firmware, floatmodel, gen, gpc, icm, job, scenario  # noqa: E402
from stats import db, signal_point  # noqa: E402

DRIFTS = (0.0, 25.0, 50.0, 100.0, 300.0)
LAYER_TOLERANCE_DB = 0.5
LOSS_TOLERANCE_DB = 0.5

# C/A at 2.046 Msps, 2048 points, 1 ms, 400 passes, three 1 kHz bins, as the PCND and PCDD runs
LAYER_CN0 = 25.0
LAYER_PASSES = 400
LAYER_BRANCHES = 10
LAYER_LAG_SHIFT = 2
SIGNAL_BIN = 1

# acceptance case 2: GPCDD fine frequency at 16 dB-Hz over 1 s
FINE_CN0 = 16.0
FINE_PASSES = 1000
FINE_BRANCHES = 16
FINE_LAG_SHIFT = 4
FINE_SEEDS = 20
FINE_RESIDUAL_HZ = 400.0
FINE_POINTS = 10
FINE_PRN = 11
BIT_PERIODS = 20
REQUIRED_SHARE = 0.9

# the reference document's blind data test: M = 10 over 1 s of 1 ms blocks, carrier known to +-500 Hz,
# every code phase searched
BLIND_CN0 = (20.0, 18.0, 16.0)
BLIND_BRANCHES = 10
BLIND_LAG_SHIFT = 4
BLIND_RESIDUAL_HZ = 500.0
BLIND_SEEDS = 100
RECIPE_CN0 = (16.0, 18.0, 20.0)

# acceptance case 5: a tone on a C/A spectral line, found by a sweep and excised
TONE_PRN = 3
TONE_CN0 = 38.0
TONE_POWER_DB = 0.0
TONE_LINE_KHZ = (150, -230, 310, 75, -402)
TONE_PASSES = 20
TONE_LOG2K = 11
TONE_SEEDS = 10
# snapshot levels are small, so a sweep of 2^11 samples a group wants a lower threshold than the reset value
TONE_THRESH = 1 << 18
# The 2-bit snapshot loses SNR to a tone of the noise power, whatever excision does
# afterwards, so the mean over seeds may sit this far below the tone-free PSNR.
TONE_MARGIN_DB = 1.5


def gpcdd_setup(passes, branches, prn=1, **fields):
    setup, code, chip_rate = scenario.ca_job(prn, passes=passes, detector=firmware.DET_GPCDD, nrot=3,
                                             rot_first=-1, **fields)
    setup.det_scale = gpc.det_scale(setup)
    return setup, code, chip_rate


def all_cells(setup):
    return [(0, b, a) for b in range(3) for a in range(setup.n)]


def stat_grid(values, setup):
    return np.asarray(values, dtype=np.float64).reshape(1, 3, setup.n)


def layer_trial(task):
    """One GPCDD job on both layers, the statistic on every cell of the three bins."""
    seed, drift = task
    setup, code, chip_rate = gpcdd_setup(LAYER_PASSES, LAYER_BRANCHES, dump=True)
    rng = np.random.default_rng(seed)
    stream, _ = scenario.signal(setup, code, chip_rate, rng, LAYER_CN0, drift=drift)
    point = signal_point(dataclasses.replace(setup, detector=firmware.DET_PCND), stream)
    cells = all_cells(setup)
    desc = gpc.with_fields(setup.descriptor(), gpc_m=LAYER_BRANCHES, cand_n=64)
    i_codes, q_codes, samples = floatmodel.snapshot_samples(stream, desc, rng)
    points = np.arange(setup.n)
    excl = (setup.excl_points, setup.excl_bins)
    cell = (0, SIGNAL_BIN, point)
    out = {}

    # floating-point layer: the same DFT across branches, in float64
    y = gpc.all_cell_outputs(desc, samples)[:, 0].reshape(LAYER_PASSES, -1)
    sums = gpc.lag_sums(y, LAYER_BRANCHES)
    power = np.abs(gpc.branch_spectrum(sums)) ** 2
    out[("float", "peak")] = floatmodel.psnr(stat_grid(power.max(axis=0), setup), points, setup.n, *excl)[0]
    real = stat_grid(sums.sum(axis=0).real, setup)
    out[("float", "real")] = floatmodel.psnr(real, points, setup.n, *excl, cell)[2]
    pcnd = stat_grid(np.sum(np.abs(y) ** 2, axis=0), setup)
    out[("float", "pcnd")] = floatmodel.psnr(pcnd, points, setup.n, *excl, cell)[2]

    # bit-accurate layer: the unit's arithmetic on every cell, not only 64
    engine = job.engine(desc, i_codes, q_codes)
    result = job.accumulate(desc, engine, keep_writebacks=True)
    cfg = gpc.GpcConfig.from_descriptor(desc, LAYER_LAG_SHIFT)
    unit = gpc.Confirmation(cfg, cells)
    for block, b, frame in engine.frames:
        unit.frame(frame.re, frame.im, frame.idx, frame.exp, block.pass_index, block.plane, b,
                   gpc.det.offset(gpc.det.DetConfig.from_descriptor(desc), b, block.pass_index))
    results = unit.finish()
    stats = stat_grid([r.stat for r in results], setup)
    out[("bit", "peak")] = floatmodel.psnr(stats, points, setup.n, *excl)[0]
    real = stat_grid(unit.sum_re.sum(axis=1), setup)
    out[("bit", "real")] = floatmodel.psnr(real, points, setup.n, *excl, cell)[2]
    grid = np.array(result.dump, dtype=np.float64).reshape(1, 3, setup.n)
    out[("bit", "pcnd")] = floatmodel.psnr(grid, points, setup.n, *excl, cell)[2]
    out["sat"] = (unit.lag_sat, unit.dft_sat, result.det_sat_count)
    return drift, out


def layers(pool, trials):
    started = time.time()
    tasks = [(seed, drift) for drift in DRIFTS for seed in range(trials)]
    runs = {drift: [] for drift in DRIFTS}
    for drift, out in pool.imap_unordered(layer_trial, tasks):
        runs[drift].append(out)

    print(f"GPCDD bit-accurate against floating-point layer: C/A, {LAYER_CN0:.0f} dB-Hz, 1 ms blocks, "
          f"{LAYER_PASSES} passes, M = {LAYER_BRANCHES}, G = {LAYER_LAG_SHIFT}, every cell of three bins, "
          f"{trials} trials per drift")
    print(f"  {'drift':>9} {'float dB':>9} {'bit dB':>8} {'diff dB':>8} {'lag sat':>8} {'DFT sat':>8}")
    ok = True
    worst = 0.0
    for drift in DRIFTS:
        floating = float(np.mean([r[("float", "peak")] for r in runs[drift]]))
        bit = float(np.mean([r[("bit", "peak")] for r in runs[drift]]))
        lag_sat = sum(int(r["sat"][0]) for r in runs[drift])
        dft_sat = sum(int(r["sat"][1]) for r in runs[drift])
        miss = abs(bit - floating) > LAYER_TOLERANCE_DB
        ok &= not miss
        worst = max(worst, abs(bit - floating))
        print(f"  {drift:5.0f} Hz/s {floating:9.2f} {bit:8.2f} {bit - floating:8.2f} {lag_sat:8d} {dft_sat:8d}"
              f"{'  MISS' if miss else ''}")
    print(f"  largest difference {worst:.2f} dB (target {LAYER_TOLERANCE_DB} dB): {'PASS' if ok else 'FAIL'}")

    # loss against the document's factors, at the signal's cell of the drift-free runs
    passes, branches = LAYER_PASSES, LAYER_BRANCHES
    document_loss = db(gpc.loss_factor(branches, passes))
    document_pcnd = db(np.sqrt(2.0 * passes))
    zero = runs[0.0]
    loss_ok = True
    print(f"GPCDD loss at 0 Hz/s, document's statistic Re F(0) at the signal cell, M = {branches}, "
          f"Nr = {passes}: document's L_GPCDD = {document_loss:.2f} dB")
    for layer in ("bit", "float"):
        gain = db(np.mean([r[(layer, "real")] for r in zero])) - db(np.mean([r[(layer, "pcnd")] for r in zero]))
        loss = document_pcnd - gain
        good = abs(loss - document_loss) <= LOSS_TOLERANCE_DB
        if layer == "bit":
            loss_ok = good
        print(f"  {layer:>5}: gain over PCND {gain:.2f} dB, loss {loss:.2f} dB (PCND's document factor "
              f"{document_pcnd:.2f} dB less the gain){'  judged ' + ('PASS' if good else 'FAIL') if layer == 'bit' else ''}")
    print(f"  ({time.time() - started:.0f} s)")
    return ok, loss_ok


@dataclasses.dataclass(frozen=True)
class Recipe:
    """A GPCDD job for acceptance case 2 and the cells it places candidates on."""

    name: str
    p: int
    branches: int
    lag_shift: int
    nrot: int
    nsub: int = 1
    sub_step: float = 0.0
    carrier: float = 0.0
    rot_first: int = 0
    candidate_bins: tuple = (0,)
    points: int = FINE_POINTS
    far_cell: bool = True
    ambiguity: bool = False

    @property
    def passes(self):
        return FINE_PASSES // self.p

    def bin_carrier(self, b, period):
        """Carrier of bin b in Hz from the nominal carrier, for a code period in seconds."""
        r, s = divmod(b, self.nsub)
        return self.carrier + s * self.sub_step + (self.rot_first + r) / period


THREE_BINS = Recipe("three-bins", p=1, branches=FINE_BRANCHES, lag_shift=FINE_LAG_SHIFT, nrot=3, rot_first=-1,
                    candidate_bins=(0, 1, 2), ambiguity=True)
CENTRE_BIN = Recipe("centre-bin", p=1, branches=FINE_BRANCHES, lag_shift=FINE_LAG_SHIFT, nrot=1)
TWO_SUB_OFFSETS = Recipe("two-sub-offsets", p=1, branches=FINE_BRANCHES, lag_shift=FINE_LAG_SHIFT, nrot=1, nsub=2,
                         sub_step=500.0, carrier=-250.0, candidate_bins=(0, 1))
THREE_SUB_OFFSETS = Recipe("three-sub-offsets", p=1, branches=FINE_BRANCHES, lag_shift=FINE_LAG_SHIFT, nrot=1,
                           nsub=3, sub_step=1000.0 / 3, carrier=-1000.0 / 3, candidate_bins=(0, 1, 2))
RECIPES = {recipe.name: recipe for recipe in (THREE_SUB_OFFSETS, TWO_SUB_OFFSETS, CENTRE_BIN, THREE_BINS)}
FINE_RECIPE = THREE_SUB_OFFSETS


def recipe_setup(recipe):
    setup, code, chip_rate = scenario.ca_job(FINE_PRN, passes=recipe.passes, detector=firmware.DET_GPCDD,
                                             nrot=recipe.nrot, rot_first=recipe.rot_first, nsub=recipe.nsub,
                                             sub_step=recipe.sub_step, carrier=recipe.carrier, p=recipe.p)
    setup.generator = cgen.ca_fields(FINE_PRN)
    setup.det_scale = gpc.det_scale(setup)
    return setup, code, chip_rate


def clean_cell(setup, stream):
    """Bin and point of the noise-free correlation peak in the job's first pass, with every bin's peak power."""
    single = dataclasses.replace(setup, detector=firmware.DET_PCND, passes=1)
    desc = single.descriptor()
    clean = dataclasses.replace(stream, noise=False)
    _, _, samples = floatmodel.snapshot_samples(clean, desc, np.random.default_rng(0))
    grids, points, _ = floatmodel.run(desc, samples, detectors=("coherent",))
    grid = grids["coherent"][0]
    b, column = np.unravel_index(np.argmax(grid), grid.shape)
    return int(b), int(points[column]), grid.max(axis=1)


def recipe_cells(recipe, point, n):
    """Candidates: a band of points in each chosen bin, and one cell half a code period away."""
    cells = [(0, b, (point + d) % n) for b in recipe.candidate_bins for d in range(-recipe.points, recipe.points + 1)]
    if recipe.far_cell:
        cells.append((0, recipe.candidate_bins[len(recipe.candidate_bins) // 2], (point + n // 2) % n))
    return cells


def firmware_fine(recipe, setup, best_bin, k, amb_lo, amb_hi):
    """Firmware's fine frequency: the bin's carrier plus the DFT bin, unwrapped by the ambiguity flags."""
    period = 1023 / (1.023e6 * (1.0 + setup.carrier / gen.CARRIER_HZ[0]))
    block = recipe.p * period
    fine = recipe.bin_carrier(best_bin, period) + float(gpc.fine_frequency(k, block))
    if recipe.ambiguity and amb_lo and gpc.signed_bin(k) > 0:
        fine -= 1.0 / block
    if recipe.ambiguity and amb_hi and gpc.signed_bin(k) < 0:
        fine += 1.0 / block
    return fine, block


def judge(recipe, setup, truth, best_bin, best_point, fine, block):
    """Right cell: within one point of the clean peak, in a bin holding at least half its power."""
    residual, point, signal_bin, bin_power = truth
    distance = min((best_point - point) % setup.n, (point - best_point) % setup.n)
    right_cell = best_bin < len(bin_power) and bin_power[best_bin] >= 0.5 * bin_power[signal_bin] and distance <= 1
    resolution = 1.0 / (recipe.branches * block)
    return right_cell, right_cell and abs(fine - residual) <= resolution


def float_candidates(recipe, setup, desc, samples, cells):
    """The recipe's job on the floating-point layer: best candidate, DFT bin and ambiguity flags."""
    y = gpc.cell_outputs(desc, samples, cells)
    power = np.abs(gpc.branch_spectrum(gpc.lag_sums(y, recipe.branches))) ** 2
    best = int(np.argmax(power.max(axis=0)))
    k = int(np.argmax(power[:, best]))
    plane, best_bin, best_point = cells[best]
    flags = [False, False]
    if recipe.ambiguity:
        bins = setup.nrot * setup.nsub
        centre = np.sum(np.abs(y[:, best]) ** 2)
        for side, neighbour in enumerate((best_bin - setup.nsub, best_bin + setup.nsub)):
            if 0 <= neighbour < bins:
                other = gpc.cell_outputs(desc, samples, [(plane, neighbour, best_point)])[:, 0]
                flags[side] = bool(np.sum(np.abs(other) ** 2) > centre)
    return best_bin, best_point, k, flags


def fine_trial(task):
    """Acceptance case 2: candidates around the signal, one GPCDD job over 1 s, on one or both layers."""
    seed, cn0, recipe, layers = task
    rng = np.random.default_rng(seed)
    setup, code, chip_rate = recipe_setup(recipe)
    residual = float(rng.uniform(-FINE_RESIDUAL_HZ, FINE_RESIDUAL_HZ))
    bits = rng.integers(0, 2, size=80)

    # Bit edges fall at a random code period of the job, not at its first one.
    edge = int(np.random.default_rng([seed, 1]).integers(0, BIT_PERIODS))
    periods = np.repeat(bits, BIT_PERIODS)[edge:]
    stream, _ = scenario.signal(setup, code, chip_rate, rng, cn0, doppler=residual, data=periods,
                                data_periods=1, on_grid=False)
    signal_bin, point, bin_power = clean_cell(setup, stream)
    truth = (residual, point, signal_bin, bin_power)

    cells = recipe_cells(recipe, point, setup.n)
    desc = gpc.descriptor(setup, branches=recipe.branches, cand_n=len(cells))
    i_codes, q_codes, samples = floatmodel.snapshot_samples(stream, desc, rng)
    result = gpc.run(desc, i_codes, q_codes, recipe.lag_shift, table=[gpc.cand_word(*c) for c in cells])

    w29 = result.report[29]
    best_bin, best_point = w29 >> 16 & 0x7F, w29 & 0x1FFF
    k = w29 >> 40 & 0x1F
    fine, block = firmware_fine(recipe, setup, best_bin, k, w29 >> 57 & 1, w29 >> 58 & 1)
    right_cell, right_freq = judge(recipe, setup, truth, best_bin, best_point, fine, block)
    row = (seed, residual, point, signal_bin, best_bin, best_point, fine, right_cell, right_freq, w29 >> 59 & 3, edge)
    if not layers:
        return row, None

    # the same candidates and samples on the floating-point layer
    f_bin, f_point, f_k, flags = float_candidates(recipe, setup, desc, samples, cells)
    f_fine, _ = firmware_fine(recipe, setup, f_bin, f_k, *flags)
    return row, (f_bin, f_point, f_fine) + judge(recipe, setup, truth, f_bin, f_point, f_fine, block)


def fine_frequency(pool, seeds, cn0=FINE_CN0, recipe=FINE_RECIPE, layers=False):
    started = time.time()
    out = sorted(pool.imap_unordered(fine_trial, [(seed, cn0, recipe, layers) for seed in range(seeds)]))
    rows = [row for row, _ in out]
    block_ms = recipe.p * 1.0
    print(f"Acceptance case 2, recipe {recipe.name}: GPCDD fine frequency, C/A PRN {FINE_PRN} at {cn0:.0f} dB-Hz "
          f"with data bits, {recipe.passes} passes of {block_ms:.0f} ms, M = {recipe.branches}, "
          f"G = {recipe.lag_shift}, {recipe.nrot * recipe.nsub} bins, candidates in bins "
          f"{list(recipe.candidate_bins)} at +-{recipe.points} points"
          f"{' and one far cell' if recipe.far_cell else ''}, residual within +-{FINE_RESIDUAL_HZ:.0f} Hz, "
          f"{seeds} seeds{', bit-accurate and floating-point layers' if layers else ''}")
    print(f"  {'seed':>4} {'residual':>9} {'edge':>4} {'point':>6} {'bin':>4} {'best bin':>8} {'best point':>10} "
          f"{'fine Hz':>8} {'cell':>5} {'freq':>5} {'sat':>4}"
          + (f" {'float bin':>9} {'point':>6} {'fine Hz':>8} {'cell':>5} {'freq':>5}" if layers else ""))
    for (seed, residual, point, signal_bin, b, best, fine, cell, freq, sat, edge), floating in out:
        line = (f"  {seed:4d} {residual:9.1f} {edge:4d} {point:6d} {signal_bin:4d} {b:8d} {best:10d} {fine:8.1f} "
                f"{str(cell):>5} {str(freq):>5} {sat:4d}")
        if floating is not None:
            f_bin, f_point, f_fine, f_cell, f_freq = floating
            line += f" {f_bin:9d} {f_point:6d} {f_fine:8.1f} {str(f_cell):>5} {str(f_freq):>5}"
        print(line)
    hits = sum(1 for row in rows if row[8])
    cells = sum(1 for row in rows if row[7])
    ok = hits >= REQUIRED_SHARE * seeds
    resolution = 1e3 / (recipe.branches * block_ms)
    print(f"  right cell {cells} of {seeds}, right cell and fine frequency within {resolution:.1f} Hz "
          f"{hits} of {seeds} (needed {REQUIRED_SHARE:.0%}): {'PASS' if ok else 'FAIL'}")
    if layers:
        f_cells = sum(1 for _, floating in out if floating[3])
        f_hits = sum(1 for _, floating in out if floating[4])
        same = sum(1 for row, floating in out if row[8] == floating[4])
        print(f"  floating-point layer: right cell {f_cells} of {seeds}, right cell and fine frequency "
              f"{f_hits} of {seeds}; the two layers agree on {same} of {seeds} seeds")
    print(f"  ({time.time() - started:.0f} s)")
    return ok


def blind_trial(task):
    """One seed of the blind data test on both layers: strongest of every cell, and its fine frequency."""
    seed, cn0 = task
    prn = seed % 32 + 1
    rng = np.random.default_rng([seed, int(cn0 * 10)])
    setup, code, chip_rate = scenario.ca_job(prn, passes=FINE_PASSES, detector=firmware.DET_GPCDD, nrot=1)
    setup.det_scale = gpc.det_scale(setup)
    residual = float(rng.uniform(-BLIND_RESIDUAL_HZ, BLIND_RESIDUAL_HZ))
    edge = int(rng.integers(0, BIT_PERIODS))
    periods = np.repeat(rng.integers(0, 2, size=80), BIT_PERIODS)[edge:]
    stream, _ = scenario.signal(setup, code, chip_rate, rng, cn0, doppler=residual, data=periods,
                                data_periods=1, on_grid=False)
    _, point, _ = clean_cell(setup, stream)
    desc = gpc.with_fields(setup.descriptor(), gpc_m=BLIND_BRANCHES, cand_n=gpc.CANDS_MAX)
    i_codes, q_codes, samples = floatmodel.snapshot_samples(stream, desc, rng)
    block = 1e-3

    def decide(stat, k):
        best = int(np.argmax(stat))
        distance = min((best - point) % setup.n, (point - best) % setup.n)
        fine = float(gpc.fine_frequency(k[best], block))
        return best, distance <= 1, fine

    # floating-point layer
    y = gpc.all_cell_outputs(desc, samples)[:, 0, 0]
    power = np.abs(gpc.branch_spectrum(gpc.lag_sums(y, BLIND_BRANCHES))) ** 2
    floating = decide(power.max(axis=0), power.argmax(axis=0))

    # bit-accurate layer: the unit's arithmetic on every cell of the bin
    engine = job.engine(desc, i_codes, q_codes)
    unit = gpc.Confirmation(gpc.GpcConfig.from_descriptor(desc, BLIND_LAG_SHIFT), [(0, 0, a) for a in range(setup.n)])
    det_cfg = gpc.det.DetConfig.from_descriptor(desc)
    for frame_block, b, frame in engine.frames:
        unit.frame(frame.re, frame.im, frame.idx, frame.exp, frame_block.pass_index, frame_block.plane, b,
                   gpc.det.offset(det_cfg, b, frame_block.pass_index))
    results = unit.finish()
    stats = np.array([r.stat for r in results], dtype=np.float64)
    bit = decide(stats, np.array([r.k for r in results]))
    return cn0, seed, prn, residual, point, floating, bit, (unit.lag_sat, unit.dft_sat, engine.fft_sat_count)


def blind(pool, seeds):
    started = time.time()
    tasks = [(seed, cn0) for cn0 in BLIND_CN0 for seed in range(seeds)]
    runs = {cn0: [] for cn0 in BLIND_CN0}
    for out in pool.imap_unordered(blind_trial, tasks):
        runs[out[0]].append(out)
    print(f"Blind data test of the reference document: C/A PRNs 1 to 32 in turn, 50 bit/s data, 2.046 Msps, "
          f"2048 points (every code phase), one bin with the carrier within +-{BLIND_RESIDUAL_HZ:.0f} Hz, "
          f"{FINE_PASSES} passes of 1 ms, M = {BLIND_BRANCHES}, G = {BLIND_LAG_SHIFT}, strongest cell of the "
          f"combined statistic, {seeds} seeds per C/N0")
    print(f"  {'C/N0':>5} {'layer':>6} {'detected':>9} {'mean |df|':>10} {'rms df':>7} {'largest':>8} "
          f"{'within 31 Hz':>12} {'agree':>6} {'sat':>4}")
    for cn0 in BLIND_CN0:
        rows = sorted(runs[cn0], key=lambda row: row[1])
        agree = sum(1 for row in rows if row[5][0] == row[6][0])
        sat = sum(1 for row in rows if any(row[7][:2]))
        for name, index in (("float", 5), ("bit", 6)):
            errors = np.array([row[index][2] - row[3] for row in rows if row[index][1]])
            found = len(errors)
            if found:
                summary = (f"{np.mean(np.abs(errors)):7.1f} Hz {np.sqrt(np.mean(errors ** 2)):7.1f} "
                           f"{np.max(np.abs(errors)):8.1f} {int(np.sum(np.abs(errors) <= 31.25)):12d}")
            else:
                summary = f"{'-':>10} {'-':>7} {'-':>8} {0:12d}"
            print(f"  {cn0:5.0f} {name:>6} {found:4d} of {seeds:<2d} {summary} {agree:6d} {sat:4d}")
    print(f"  ({time.time() - started:.0f} s)")


def tone_stream(setup, code, chip_rate, seed, with_tone):
    rng = np.random.default_rng(seed)
    tone_hz = TONE_LINE_KHZ[seed % len(TONE_LINE_KHZ)] * 1000.0
    sat = gen.Satellite(code=code, chip_rate=chip_rate, cn0_dbhz=TONE_CN0, doppler=float(rng.uniform(-300, 300)),
                        code_phase=float(rng.uniform(0, 1023)), carrier_phase=float(rng.random()))
    tones = [gen.Tone(tone_hz, TONE_POWER_DB, phase=float(rng.random()))] if with_tone else []
    return gen.Stream(rate=setup.rate_hz, satellites=[sat], tones=tones), tone_hz


def tone_trial(seed):
    """Acceptance case 5: sweep, tone table, excised job, against the same samples without the tone."""
    setup, code, chip_rate = scenario.ca_job(TONE_PRN, passes=TONE_PASSES, detector=firmware.DET_PCND, nrot=3,
                                             rot_first=-1, excl_points=3)
    desc = setup.descriptor()
    desc[0] |= 1 << 9
    count = max(icm.sweep_length(TONE_LOG2K), floatmodel.wipe.samples_needed(desc) + 16)
    codes_by_case = {}
    for with_tone in (True, False):
        stream, tone_hz = tone_stream(setup, code, chip_rate, seed, with_tone)
        i_codes, q_codes, _ = gen.snapshot(stream, count, np.random.default_rng(seed + 77))
        codes_by_case[with_tone] = (i_codes, q_codes)

    # sweep on the snapshot samples, as reader 1 gives them (levels +-1 and +-3)
    i_codes, q_codes = codes_by_case[True]
    levels_re, levels_im = gen.snap_level(i_codes), gen.snap_level(q_codes)
    sweep = icm.sweep(levels_re, levels_im, TONE_LOG2K, TONE_THRESH)
    table = icm.ToneTable()
    table.update(sweep.peaks)
    tones = [(entry.valid, entry.freq) for entry in table.entries]
    tone_bin = icm.frequency_bin(tone_hz, setup.rate_hz)
    detected = any(entry.valid and min((entry.bin - tone_bin) % 1024, (tone_bin - entry.bin) % 1024) <= 1
                   for entry in table.entries)

    excised = icm.excised_job(desc, i_codes, q_codes, tones)
    plain = job.run(desc, i_codes, q_codes)
    clean = job.run(desc, *codes_by_case[False])
    fields = {name: firmware.report_fields(r.report) for name, r in
              (("excised", excised), ("plain", plain), ("clean", clean))}
    centre = tone_hz / setup.rate_hz * 2046
    covered = any(r is not None and (round(centre) - r[0]) % setup.n < r[1] for r in excised.excision)
    peak = {name: (f["peaks"][0]["bin"], f["peaks"][0]["point"]) for name, f in fields.items()}
    same_cell = peak["excised"] == peak["clean"]
    psnr = {name: f["psnr"] / 256.0 for name, f in fields.items()}
    return seed, tone_hz, detected, covered, peak, psnr, same_cell, sweep.shift, len(sweep.peaks)


def tones(pool, seeds):
    started = time.time()
    rows = sorted(pool.imap_unordered(tone_trial, range(seeds)), key=lambda row: row[0])
    print(f"Acceptance case 5: C/A PRN {TONE_PRN} at {TONE_CN0:.0f} dB-Hz, 2.046 Msps, 2048 points, "
          f"{TONE_PASSES} PCND passes, a tone {TONE_POWER_DB:.0f} dB above the noise on a C/A line, sweep with "
          f"K = 2^{TONE_LOG2K}, default thresholds, {seeds} seeds")
    print(f"  {'seed':>4} {'tone kHz':>8} {'found':>5} {'covered':>7} {'clean cell':>11} {'excised cell':>12} "
          f"{'tone cell':>11} {'clean dB':>8} {'excised':>8} {'tone dB':>8}")
    ok = True
    for seed, tone_hz, detected, covered, peak, psnr, same, shift, found in rows:
        good = detected and covered and same
        ok &= good
        print(f"  {seed:4d} {tone_hz / 1e3:8.0f} {str(detected):>5} {str(covered):>7} {str(peak['clean']):>11} "
              f"{str(peak['excised']):>12} {str(peak['plain']):>11} {psnr['clean']:8.2f} {psnr['excised']:8.2f} "
              f"{psnr['plain']:8.2f}{'' if good else '  MISS'}")
    loss = float(np.mean([row[5]["clean"] - row[5]["excised"] for row in rows]))
    ok &= loss <= TONE_MARGIN_DB
    print(f"  mean PSNR loss with the tone excised {loss:.2f} dB against the tone-free PSNR (margin "
          f"{TONE_MARGIN_DB} dB)")
    print(f"  every seed: tone found, its bin excised, the tone-free peak cell; mean loss within the margin: "
          f"{'PASS' if ok else 'FAIL'}")
    print(f"  ({time.time() - started:.0f} s)")
    return ok


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("command", choices=("layers", "fine", "tones", "acceptance", "blind", "all"))
    parser.add_argument("--trials", type=int, default=100)
    parser.add_argument("--seeds", type=int, default=None)
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--cn0", type=float, default=FINE_CN0, help="C/N0 of case 2; the case is judged at 16 dB-Hz")
    parser.add_argument("--recipe", choices=sorted(RECIPES), default=FINE_RECIPE.name,
                        help="GPCDD job of case 2; the case is judged with the default")
    parser.add_argument("--layers", action="store_true", help="case 2 on the floating-point layer as well")
    args = parser.parse_args()

    results = []
    with multiprocessing.Pool(args.jobs) as pool:
        if args.command in ("layers", "all"):
            layer_ok, loss_ok = layers(pool, args.trials)
            results += [("GPCDD layers", layer_ok), ("GPCDD loss", loss_ok)]
        if args.command in ("fine", "acceptance", "all"):
            results.append(("acceptance 2", fine_frequency(pool, args.seeds or FINE_SEEDS, args.cn0,
                                                           RECIPES[args.recipe], args.layers)))
        if args.command == "blind":
            blind(pool, args.seeds or BLIND_SEEDS)
            for cn0 in RECIPE_CN0:
                fine_frequency(pool, FINE_SEEDS, cn0, FINE_RECIPE, layers=True)
        if args.command in ("tones", "acceptance", "all"):
            results.append(("acceptance 5", tones(pool, args.seeds or TONE_SEEDS)))
    if results:
        print("Summary: " + ", ".join(f"{name} {'PASS' if good else 'FAIL'}" for name, good in results))
    return 0 if all(good for _, good in results) else 1


if __name__ == "__main__":
    sys.exit(main())

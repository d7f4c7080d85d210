#!/usr/bin/env python3
"""BOC tracking statistics on the bit-accurate model: side-peak monitor false jumps and MBOC losses."""
import argparse
import multiprocessing
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from mgn_model import boc, codes, lpa, trk, trkloop, trksig  # noqa: E402

MEM_BASE = 0x100
RATE_4M_HZ = trksig.TICK_HZ / 5
RATE_20M_HZ = trksig.TICK_HZ
WINDOWS = (10, 25, 50, 100)
MARGINS = (32, 64, 128, 192)
CHUNK_MS = 200


def memory_channel(code, boc_k=2, dump_ms=1, epoch_ms=4, spacing_el=32):
    memory = boc.Memory()
    memory.load(MEM_BASE, code)
    fields = boc.memory_fields(len(code), MEM_BASE, boc_k=boc_k)
    return trk.ChannelConfig(fields=fields, memory=memory, dump_ms=dump_ms, epoch_ms=epoch_ms,
                             spacing_el=spacing_el, spacing_v=256 // boc_k)


def run_open_loop(config, signal, rate, seconds, seed, on_dump, offset=0.0):
    """The channel started on the signal (offset chips early) with exact words, fed in chunks; on_dump sees
    every dump."""
    rng = np.random.default_rng(seed)
    rate_hz = trksig.TICK_HZ / trksig.RATE_DECIMATION[rate]
    first = 1000
    start = trk.start_for(signal, first + trksig.RATE_DECIMATION[rate] - 1 - first % trksig.RATE_DECIMATION[rate],
                          rate_hz)
    length = len(signal.components[0].code)
    position = ((start.chip << 32 | start.code_phase) + int(round(offset * 2**32))) % (length << 32)
    start.chip, start.code_phase = position >> 32, position & 0xFFFFFFFF
    channel = trk.Channel(config, start)
    chunk = int(CHUNK_MS * 1e-3 * trksig.TICK_HZ)
    last = first + int(seconds * trksig.TICK_HZ)
    for low in range(first, last, chunk):
        stream = trksig.stream_samples([signal], rate, low, min(low + chunk, last), rng)
        keep = stream.tick >= start.tick
        gap = np.zeros(int(keep.sum()), dtype=np.int64)
        channel.feed(stream.tick[keep], stream.i[keep], stream.q[keep], gap, start.carr_freq, start.code_freq)
        for dump in channel.dumps:
            on_dump(dump)
        del channel.dumps[:]
    return start


# side-peak monitor on a main-peak channel

def spm_trial(task):
    cn0, seed, seconds, offset = task
    started = time.time()
    code = boc.e1_like(seed)
    config = memory_channel(code)
    # zero Doppler and a code rate of exactly 2^30 per sample keep the channel on the peak open loop
    signal = trksig.memory_code(code, boc_k=2, chip_rate=codes.CA_CHIP_RATE, cn0_dbhz=cn0, doppler=0.0,
                                code_phase=float(np.random.default_rng(seed).uniform(0, len(code))),
                                carrier_phase=float(np.random.default_rng(seed + 1).random()))
    monitors = {}
    for window in WINDOWS:
        for margin in MARGINS:
            assist = lpa.SidePeakMonitor()
            assist.configure(0, on=True, window=window, margin=margin)
            monitors[window, margin] = [assist, 0, 0]
    powers = np.zeros(3)
    count = [0]

    def on_dump(dump):
        bus = trkloop.BusDump.from_model(0, dump, boc=True)
        count[0] += 1
        s = dump.sums
        powers[:] += (s[0] ** 2 + s[1] ** 2, s[4] ** 2 + s[5] ** 2, s[8] ** 2 + s[9] ** 2)
        for entry in monitors.values():
            event = entry[0].handle(bus, bus.gen, 0)
            if event is not None:
                entry[1] += 1
                # half a chip early puts VL on the main peak
                entry[2] += event.direction == (1 if offset > 0 else 0)

    start = run_open_loop(config, signal, trksig.RATE_4M, seconds, seed, on_dump, offset)
    assert start.code_freq == 1 << 30
    return dict(cn0=cn0, seed=seed, dumps=count[0], events={k: v[1] for k, v in monitors.items()},
                right={k: v[2] for k, v in monitors.items()},
                ratio=(powers[0] / powers[1], powers[2] / powers[1]), seconds=time.time() - started)


def run_spm(args):
    tasks = [(cn0, seed, args.seconds, args.offset) for cn0 in args.cn0 for seed in range(args.seeds)]
    with multiprocessing.Pool(args.jobs) as pool:
        results = list(pool.imap_unordered(spm_trial, tasks))
    for r in sorted(results, key=lambda r: (r["cn0"], r["seed"])):
        print(f"C/N0 {r['cn0']:.0f} dB-Hz seed {r['seed']}: {r['dumps']} dumps of 4 ms, mean |VE|^2/|P|^2 "
              f"{r['ratio'][0]:.3f}, |VL|^2/|P|^2 {r['ratio'][1]:.3f}, {r['seconds']:.0f} s")
    if args.offset:
        print(f"channel {args.offset} chips early, on a side peak: windows with the main peak's side winning / "
              "windows closed")
    else:
        print("false jumps per window (windows with a winning side / windows closed)")
    print(f"{'C/N0':>6} {'WINDOW':>7} " + " ".join(f"{'M=' + str(m):>14}" for m in MARGINS))
    for cn0 in args.cn0:
        runs = [r for r in results if r["cn0"] == cn0]
        for window in WINDOWS:
            closed = sum(r["dumps"] // window for r in runs)
            cells = []
            for margin in MARGINS:
                events = sum(r["right" if args.offset else "events"][window, margin] for r in runs)
                cells.append(f"{events:>5}/{closed:<5} {events / closed:6.4f}" if closed else "none")
            print(f"{cn0:6.0f} {window:7d} " + " ".join(f"{c:>14}" for c in cells))
    return 0


# MBOC through a BOC(1,1) replica

MBOC_EXPECTED = dict(cboc=0.41, tmboc=1.12, qmboc=0.56)
MBOC_TOLERANCE = 0.3


def prompt_power(component, length, seed, dumps):
    signal = trksig.Signal(components=[component], chip_rate=codes.CA_CHIP_RATE, carrier_hz=trksig.L1_HZ,
                           cn0_dbhz=80.0, doppler=0.0, code_phase=0.0, carrier_phase=0.0)
    code = component.code
    config = memory_channel(code, epoch_ms=length // 1023, spacing_el=32)
    rng = np.random.default_rng(seed)
    start = trk.start_for(signal, 1000, RATE_20M_HZ)
    last = 1000 + int((dumps + 1.5) * length / codes.CA_CHIP_RATE * RATE_20M_HZ)
    stream = trksig.stream_samples([signal], trksig.RATE_20M, 1000, last, rng, noise=False)
    result = trk.Channel(config, start).run(stream)
    power = [d.sums[4] ** 2 + d.sums[5] ** 2 for d in result.dumps]
    return float(np.mean(power)), len(power)


def run_mboc(args):
    failures = 0
    for kind in ("cboc", "tmboc", "qmboc"):
        length = boc.E1_LENGTH if kind == "cboc" else boc.L1C_LENGTH
        code = boc.random_chips(length, args.seed)
        reference, dumps = prompt_power(trksig.Component(code=code, boc_k=2), length, args.seed, args.dumps)
        measured, _ = prompt_power(trksig.Component(code=code, mboc=kind), length, args.seed, args.dumps)
        loss = 10 * np.log10(reference / measured)
        ok = abs(loss - MBOC_EXPECTED[kind]) <= MBOC_TOLERANCE
        failures += not ok
        print(f"{kind}: {dumps} dumps of {length} chips at 20.46 Msps, BOC(1,1) replica, loss {loss:.3f} dB "
              f"against a BOC(1,1) signal of the same power (expected {MBOC_EXPECTED[kind]:.2f} dB "
              f"within {MBOC_TOLERANCE} dB): {'pass' if ok else 'FAIL'}")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    sub = parser.add_subparsers(dest="run", required=True)
    spm = sub.add_parser("spm", help="false jumps of the side-peak monitor on a main-peak BOC(1,1) channel")
    spm.add_argument("--cn0", type=float, nargs="+", default=[20.0, 25.0])
    spm.add_argument("--seeds", type=int, default=2)
    spm.add_argument("--seconds", type=float, default=20.0, help="signal per seed")
    spm.add_argument("--jobs", type=int, default=2)
    spm.add_argument("--offset", type=float, default=0.0, help="start the channel this many chips early")
    mboc = sub.add_parser("mboc", help="CBOC, TMBOC and QMBOC pilots through a BOC(1,1) replica")
    mboc.add_argument("--seed", type=int, default=1)
    mboc.add_argument("--dumps", type=int, default=4)
    args = parser.parse_args()
    started = time.time()
    status = run_spm(args) if args.run == "spm" else run_mboc(args)
    print(f"{args.run}: {time.time() - started:.0f} s")
    return status


if __name__ == "__main__":
    sys.exit(main())

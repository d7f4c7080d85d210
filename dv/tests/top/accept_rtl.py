#!/usr/bin/env python3
"""Stimulus and expected results of acceptance case 1 at full length on the RTL."""
import argparse
import json
import pathlib
import sys
import time

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv/model"))

import acceptance  # noqa: E402
from mgn_model import fe, gen, snap, wipe  # noqa: E402

# quiet lines in front of the samples, as the bench's other sample files have
LEAD_IN = 64
CHUNK = 1 << 21
# 2 ms of spare capture behind the job's last sample
SPARE_SAMPLES = 2 * 20460
SNAP_THRESH = 32


def descriptor(passes, thresh_db, start_tick=0, dump_addr=0):
    search = acceptance.cold_search(passes)
    search.thresh_db = thresh_db
    search.tag = 0xEE
    search.dump = True
    search.dump_addr = dump_addr
    search.start_tick = start_tick
    return search.descriptor()


def port_chunk(stream, start, count, rng):
    """2-bit port samples of stream A with a fixed quantizer step (unit noise per component)."""
    x = gen.baseband(stream, count, rng, start)
    step = gen.AGC_STEP[2]
    i = gen.port_value(gen.quantize(x.real, 2, step))
    q = gen.port_value(gen.quantize(x.imag, 2, step))
    return gen.FrontEndSamples(i=i, q=q, mode=np.ones(count, dtype=np.int64), valid=np.ones(count, dtype=np.int64))


def hex_lines(fields_a, fields_b):
    """Player lines "aaa bbb" for arrays of 12-bit fields, without a Python loop per line."""
    digits = np.frombuffer(b"0123456789abcdef", dtype=np.uint8)
    lines = np.empty((len(fields_a), 8), dtype=np.uint8)
    for column, (source, shift) in enumerate([(fields_a, 8), (fields_a, 4), (fields_a, 0), (None, 0),
                                              (fields_b, 8), (fields_b, 4), (fields_b, 0), (None, 0)]):
        if source is None:
            lines[:, column] = ord(" ") if column == 3 else ord("\n")
        else:
            lines[:, column] = digits[(np.asarray(source) >> shift) & 0xF]
    return lines.tobytes()


def prepare(args):
    """Sample file for the player and the snapshot codes that the front end makes of it."""
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    desc = descriptor(args.passes, args.thresh_db)
    count = wipe.samples_needed(desc) + SPARE_SAMPLES
    sat = acceptance.satellite(args.seed)
    stream = gen.Stream(rate=gen.FS_FE, satellites=[sat])
    rng = np.random.default_rng(args.seed + 7919)
    i_codes = np.empty(count, dtype=np.int8)
    q_codes = np.empty(count, dtype=np.int8)
    started = time.time()
    with open(out / "samples.txt", "wb") as handle:
        handle.write(hex_lines(np.zeros(LEAD_IN, dtype=np.int64), np.zeros(LEAD_IN, dtype=np.int64)))
        for start in range(0, count, CHUNK):
            length = min(CHUNK, count - start)
            ports = port_chunk(stream, start, length, rng)
            handle.write(hex_lines(gen.player_field(ports), np.zeros(length, dtype=np.int64)))

            # At 20.46 Msps with no IF and no DC removal the front end keeps no state
            # from sample to sample, so chunks go through it one at a time.
            stream_out = fe.run_stream(ports.i, ports.q, ports.mode, ports.valid, fe.RATE_20M)
            i_codes[start:start + length] = snap.quantize(stream_out.i, SNAP_THRESH)
            q_codes[start:start + length] = snap.quantize(stream_out.q, SNAP_THRESH)
    np.savez(out / "codes.npz", i=i_codes, q=q_codes)
    truth = dict(seed=args.seed, doppler=sat.doppler, code_phase=sat.code_phase, cn0=sat.cn0_dbhz,
                 samples=count, passes=args.passes, thresh_db=args.thresh_db, seconds=time.time() - started)
    (out / "stimulus.json").write_text(json.dumps(truth, indent=1))
    print(f"{count} samples, {time.time() - started:.0f} s")
    return 0


def expect(args):
    """Expected report and dump for the job as the bench placed it (start tick, dump address)."""
    out = pathlib.Path(args.out)
    started = time.time()
    desc = descriptor(args.passes, args.thresh_db, args.start_tick, args.dump_addr)
    codes = np.load(out / "codes.npz")
    report, dump = acceptance.run_streamed(desc, codes["i"], codes["q"], dump=True)
    np.savez(out / "expected_partial.npz", report=np.array([int(w) & (2**64 - 1) for w in report], dtype=np.uint64),
             dump=np.array([int(w) & (2**64 - 1) for w in dump], dtype=np.uint64))
    (out / "expected_partial.npz").rename(out / "expected.npz")
    print(f"model done in {time.time() - started:.0f} s")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("step", choices=("prepare", "expect"))
    parser.add_argument("--out", required=True)
    parser.add_argument("--passes", type=int, default=acceptance.PASSES)
    parser.add_argument("--seed", type=int, default=0)
    parser.add_argument("--thresh-db", type=float, default=acceptance.THRESH_DB)
    parser.add_argument("--start-tick", type=int, default=0)
    parser.add_argument("--dump-addr", type=int, default=0)
    args = parser.parse_args()
    return prepare(args) if args.step == "prepare" else expect(args)


if __name__ == "__main__":
    sys.exit(main())

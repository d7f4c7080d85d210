"""Stream player files: front-end output samples placed on core cycles."""
import numpy as np

from mgn_model import trksig

# core cycles from the entry register to the stream output, per rate
OUTPUT_LATENCY = {trksig.RATE_20M: 5, trksig.RATE_4M: 7, trksig.RATE_2M: 11}


def entry_cycles(first_tick, last_tick, rng=None):
    """Core cycle of every FIFO entry, three cycles apart with optional crossing jitter."""
    ticks = np.arange(first_tick, last_tick, dtype=np.int64)
    cycles = 3 * (ticks - first_tick)
    if rng is not None:
        # an entry seen one cycle late; spacing stays at least two cycles
        late = rng.random(len(ticks)) < 0.2
        cycles = cycles + late.astype(np.int64)
    return ticks, cycles


def _field(valid, gap, tick, i, q):
    return (int(valid) << 67) | (int(gap) << 66) | ((int(tick) & (2**48 - 1)) << 16) | ((int(i) & 0xFF) << 8) | (int(q) & 0xFF)


def write_player_file(path, first_tick, last_tick, stream_a=None, rate_a=None, stream_b=None, rate_b=None,
                      rng=None, delays=(0, 0)):
    """Write the player file and return the core cycle of each sample, per stream.

    delays holds extra core cycles per stream between an entry and its output sample.
    """
    ticks, cycles = entry_cycles(first_tick, last_tick, rng)
    events = {}
    for tick, cycle in zip(ticks.tolist(), cycles.tolist()):
        events[cycle] = [0, 0, tick]
    placed = []
    for slot, (stream, rate, delay) in enumerate(((stream_a, rate_a, delays[0]), (stream_b, rate_b, delays[1]))):
        if stream is None:
            placed.append(None)
            continue
        index = stream.tick - first_tick
        at = cycles[index] + OUTPUT_LATENCY[rate] + delay
        for cycle, tick, i, q, gap in zip(at.tolist(), stream.tick.tolist(), stream.i.tolist(), stream.q.tolist(),
                                          stream.gap.tolist()):
            entry = events.get(cycle)
            if entry is None:
                newest = ticks[np.searchsorted(cycles, cycle, side="right") - 1]
                entry = events[cycle] = [0, 0, int(newest)]
            entry[slot] = _field(1, gap, tick, i, q)
        placed.append(at)
    lines = []
    previous = -1
    for cycle in sorted(events):
        field_a, field_b, tick = events[cycle]
        lines.append(f"{cycle - previous - 1:x} {field_a:017x} {field_b:017x} {tick:012x}\n")
        previous = cycle
    with open(path, "w") as handle:
        handle.write("".join(lines))
    return placed

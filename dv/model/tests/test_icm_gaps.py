"""Gap rule of the interference monitor's tap sweeps, with and without the flush flag."""
import numpy as np

from mgn_model import icm

LOG2K = 10
LENGTH = icm.sweep_length(LOG2K)
THRESH = 1 << 22
PROCESSING = 500
SECOND = LENGTH + PROCESSING


def tone(count, freq=0.1, amplitude=40.0, noise=10.0, seed=0):
    rng = np.random.default_rng(seed)
    n = np.arange(count)
    x = noise * (rng.standard_normal(count) + 1j * rng.standard_normal(count)) + amplitude * np.exp(2j * np.pi * freq * n)
    return np.clip(np.round(x.real), -128, 127).astype(np.int64), np.clip(np.round(x.imag), -128, 127).astype(np.int64)


def flags(count, indices):
    marked = np.zeros(count, dtype=bool)
    marked[list(indices)] = True
    return marked


def run(count, gaps=(), flush=(), other=(), other_flush=(), tables=None):
    x_re, x_im = tone(count)
    sweeps = icm.TapSweeps(LOG2K, THRESH, tables=tables, processing=PROCESSING)
    sweeps.run(x_re, x_im, flags(count, gaps), flags(count, other), flags(count, flush), flags(count, other_flush))
    return sweeps, x_re, x_im


def valid_entries(table):
    return [t for t, entry in enumerate(table.entries) if entry.valid]


def test_no_gap_sweeps_back_to_back():
    sweeps, _, _ = run(2 * LENGTH + PROCESSING)
    assert [r.start for r in sweeps.results] == [0, SECOND]
    assert sweeps.results[0].new and not sweeps.results[1].new


def test_plain_gap_restarts_sweep_and_keeps_table():
    gap = SECOND + 20000
    sweeps, x_re, x_im = run(gap + LENGTH, [gap])
    assert [r.start for r in sweeps.results] == [0, gap]
    (event,) = sweeps.gaps
    assert (event.index, event.lost, event.discarded, event.flush) == (gap, False, "restarted", False)
    expected = icm.sweep(x_re[gap:], x_im[gap:], LOG2K, THRESH)
    assert sweeps.results[1].sweep.peaks == expected.peaks
    assert not sweeps.results[1].new and not sweeps.results[1].lost, "the kept entry matches the tone again"
    assert valid_entries(sweeps.tables[0]) == [0] and sweeps.tables[0].entries[0].age == 0


def test_plain_gap_leaves_table_untouched_until_next_update():
    gap = SECOND + 20000
    sweeps, _, _ = run(gap + 10, [gap])
    entry = sweeps.tables[0].entries[0]
    assert entry.valid and entry.bin == icm.frequency_bin(0.1, 1.0) and entry.age == 0
    assert len(sweeps.results) == 1


def test_flush_gap_restarts_sweep_and_empties_table():
    gap = SECOND + 20000
    sweeps, x_re, x_im = run(gap + LENGTH, [gap], [gap])
    assert [r.start for r in sweeps.results] == [0, gap]
    (event,) = sweeps.gaps
    assert (event.index, event.lost, event.discarded, event.flush) == (gap, True, "restarted", True)
    expected = icm.sweep(x_re[gap:], x_im[gap:], LOG2K, THRESH)
    assert sweeps.results[1].sweep.peaks == expected.peaks
    assert sweeps.results[1].new, "the emptied table takes the tone again as a new entry"


def test_flush_gap_empties_table_and_keeps_fields():
    sweeps, _, _ = run(LENGTH + 10, [LENGTH + 5], [LENGTH + 5])
    entries = sweeps.tables[0].entries
    assert not valid_entries(sweeps.tables[0])
    assert entries[0].power > 0 and entries[0].bin == icm.frequency_bin(0.1, 1.0)


def test_flush_gap_on_empty_table_sets_no_lost():
    sweeps, _, _ = run(5000, [3000], [3000])
    assert sweeps.gaps[0].lost is False and sweeps.gaps[0].discarded == "restarted"


def test_gap_before_first_sample_taken():
    for flush in ((), (0,)):
        sweeps, _, _ = run(LENGTH, [0], flush)
        assert sweeps.gaps[0].discarded == "none"
        assert [r.start for r in sweeps.results] == [0]


def test_plain_gap_while_finishing_lets_sweep_update_table():
    gap = LENGTH + 100
    sweeps, _, _ = run(2 * LENGTH + PROCESSING, [gap])
    assert (sweeps.gaps[0].discarded, sweeps.gaps[0].lost) == ("none", False)
    assert [r.start for r in sweeps.results] == [0, SECOND]
    assert sweeps.results[0].counted and sweeps.results[0].new
    assert valid_entries(sweeps.tables[0]) == [0]


def test_flush_gap_while_finishing_ends_sweep_without_count():
    gap = LENGTH + 100
    sweeps, _, _ = run(gap + LENGTH, [gap], [gap])
    assert (sweeps.gaps[0].discarded, sweeps.gaps[0].lost) == ("finishing", True)
    assert [r.start for r in sweeps.results] == [0, gap]
    assert [r.counted for r in sweeps.results] == [False, True]


def other_table():
    tables = [icm.ToneTable(), icm.ToneTable()]
    tables[1].entries[2] = icm.Entry(True, 40, icm.bin_freq(40), 1000, 0)
    return tables


def test_plain_gap_on_other_stream_keeps_both_tables():
    count = 2 * LENGTH + PROCESSING
    other = SECOND + 100
    sweeps, _, _ = run(count, other=[other], tables=other_table())
    assert valid_entries(sweeps.tables[1]) == [2] and not sweeps.gaps[0].lost and sweeps.gaps[0].other
    assert [r.start for r in sweeps.results] == [0, SECOND]
    assert valid_entries(sweeps.tables[0]) == [0]


def test_flush_gap_on_other_stream_empties_other_table_only():
    count = 2 * LENGTH + PROCESSING
    other = SECOND + 100
    sweeps, _, _ = run(count, other=[other], other_flush=[other], tables=other_table())
    assert not valid_entries(sweeps.tables[1]) and sweeps.gaps[0].lost
    assert [r.start for r in sweeps.results] == [0, SECOND]
    assert valid_entries(sweeps.tables[0]) == [0]

"""Gap and CTRL-write rules of the interference monitor's snapshot sweeps."""
import copy

import numpy as np

from mgn_model import gen, icm

LOG2K = 10
LENGTH = icm.sweep_length(LOG2K)
THRESH = 1 << 16
TONE_BIN = 100
OTHER_BIN = 300


def window(seed=3, tones=((TONE_BIN, 3.0),)):
    rate = gen.FS_FE
    stream = gen.Stream(rate=rate, tones=[gen.Tone(b * rate / 1024, power) for b, power in tones])
    i_codes, q_codes, _ = gen.snapshot(stream, LENGTH, np.random.default_rng(seed))
    return gen.snap_level(i_codes), gen.snap_level(q_codes)


WINDOW = window()
SWEEP = icm.sweep(*WINDOW, LOG2K, THRESH)


def filled_tables():
    """Stream A holds the tone, found by an earlier sweep, and stream B one entry of its own."""
    tables = [icm.ToneTable(), icm.ToneTable()]
    tables[0].update(SWEEP.peaks)
    tables[0].entries[0].age = 1
    tables[1].entries[1] = icm.Entry(True, OTHER_BIN, icm.bin_freq(OTHER_BIN), 5000, 0)
    return tables


def sweeps(tables=None, snap_stream=0):
    model = icm.SnapshotSweeps(*WINDOW, LOG2K, THRESH, snap_stream, filled_tables() if tables is None else tables)
    model.start()
    return model


def valid_entries(table):
    return [t for t, entry in enumerate(table.entries) if entry.valid]


def test_window_holds_the_tone():
    assert [b for b, _ in SWEEP.peaks] == [TONE_BIN]


def test_sweep_without_gap_updates_table_once():
    model = sweeps(snap_stream=1)
    model.finish()
    assert (model.count, model.requests, model.enable) == (1, 1, False)
    assert model.status == icm.STATUS_SWEEP | icm.STATUS_NEW[1]
    assert valid_entries(model.tables[1]) == [0, 1] and model.tables[1].entries[0].bin == TONE_BIN
    assert model.seeds == [(1, 0)]


def test_plain_gap_while_reading_keeps_table_and_requests_window_again():
    model = sweeps()
    before = copy.deepcopy(model.tables[0])
    event = model.gap(0, phase=icm.READING)
    assert (event.discarded, event.lost, event.flush) == ("restarted", False, False)
    assert model.tables[0] == before and model.status == 0 and model.count == 0
    assert model.enable and model.requests == 2
    model.finish()
    assert model.count == 1 and model.requests == 2
    assert model.status == icm.STATUS_SWEEP, "the kept entry matches the tone, so no NEW and no seed"
    entry = model.tables[0].entries[0]
    assert entry.valid and entry.age == 0 and entry.power == SWEEP.peaks[0][1] and not model.seeds


def test_plain_gap_in_spectrum_restarts_as_while_reading():
    reading = sweeps()
    reading.gap(0, phase=icm.READING)
    reading.finish()
    spectrum = sweeps()
    spectrum.gap(0, phase=icm.SPECTRUM)
    spectrum.finish()
    assert spectrum.requests == 2 and spectrum.tables == reading.tables and spectrum.status == reading.status


def test_every_plain_gap_asks_for_the_window_again():
    model = sweeps()
    for phase in (icm.READING, icm.SPECTRUM, icm.READING):
        model.gap(0, phase=phase)
    model.finish()
    assert (model.requests, model.count) == (4, 1)


def test_plain_gap_meeting_table_update_lets_it_finish_and_count():
    model = sweeps()
    event = model.gap(0, phase=icm.UPDATE)
    assert (event.discarded, event.lost) == ("none", False)
    assert (model.count, model.requests, model.enable) == (1, 1, False)
    assert model.status == icm.STATUS_SWEEP and model.tables[0].entries[0].age == 0
    model.finish()
    assert model.count == 1, "the sweep ended with its update and nothing is left to finish"


def test_flush_gap_while_reading_empties_table_and_restarts():
    model = sweeps()
    event = model.gap(0, flush=True, phase=icm.READING)
    assert (event.discarded, event.lost, event.flush) == ("restarted", True, True)
    assert not valid_entries(model.tables[0]) and model.tables[0].entries[0].bin == TONE_BIN
    assert model.status == icm.STATUS_LOST[0] and model.enable and model.requests == 2
    model.finish()
    assert model.count == 1 and model.seeds == [(0, 0)]
    assert model.status == icm.STATUS_LOST[0] | icm.STATUS_NEW[0] | icm.STATUS_SWEEP
    assert valid_entries(model.tables[0]) == [0]


def test_flush_gap_meeting_table_update_restarts_the_sweep():
    model = sweeps()
    event = model.gap(0, flush=True, phase=icm.UPDATE)
    assert (event.discarded, event.lost) == ("restarted", True)
    assert model.count == 0 and model.enable and model.requests == 2 and not valid_entries(model.tables[0])
    assert model.status == icm.STATUS_LOST[0]
    model.finish()
    assert model.count == 1 and valid_entries(model.tables[0]) == [0]


def test_flush_gap_cutting_update_short_keeps_seeds_and_new():
    tables = [icm.ToneTable(), icm.ToneTable()]
    model = sweeps(tables)
    event = model.gap(0, flush=True, phase=icm.UPDATE, written=1)
    assert event.lost, "the entry written before the cut was valid when the gap emptied the table"
    assert model.status == icm.STATUS_NEW[0] | icm.STATUS_LOST[0] and model.seeds == [(0, 0)]
    assert not valid_entries(model.tables[0]) and model.count == 0 and model.requests == 2
    untouched = sweeps([icm.ToneTable(), icm.ToneTable()])
    untouched.gap(0, flush=True, phase=icm.UPDATE, written=0)
    assert untouched.status == 0 and not untouched.gaps[0].lost and not untouched.seeds


def test_gap_on_other_stream_leaves_sweep_alone():
    model = sweeps()
    plain = model.gap(1, phase=icm.READING)
    assert (plain.discarded, plain.lost, plain.other) == ("none", False, True)
    assert valid_entries(model.tables[1]) == [1]
    flush = model.gap(1, flush=True, phase=icm.UPDATE)
    assert (flush.discarded, flush.lost) == ("none", True) and not valid_entries(model.tables[1])
    assert model.requests == 1 and model.enable and model.status == icm.STATUS_LOST[1]
    model.finish()
    assert model.count == 1 and valid_entries(model.tables[0]) == [0]


def test_gap_after_the_sweep_ended():
    model = sweeps()
    model.finish()
    status = model.status
    plain = model.gap(0)
    assert plain.discarded == "none" and model.requests == 1 and model.status == status
    flush = model.gap(0, flush=True)
    assert flush.lost and not valid_entries(model.tables[0]) and model.count == 1 and not model.enable


def test_ctrl_write_ends_sweep_unless_it_meets_the_update():
    ended = sweeps()
    ended.ctrl_write(False, icm.SPECTRUM)
    assert (ended.count, ended.enable, ended.status) == (0, False, 0)
    met = sweeps()
    met.ctrl_write(False, icm.UPDATE)
    assert (met.count, met.enable) == (1, False) and met.status == icm.STATUS_SWEEP
    again = sweeps()
    again.ctrl_write(True, icm.READING)
    assert (again.count, again.enable, again.requests) == (0, True, 2)


def test_reader_error_after_restart_ends_sweep_and_keeps_table():
    model = sweeps()
    before = copy.deepcopy(model.tables[0])
    model.gap(0, phase=icm.READING)
    model.reader_error()
    assert (model.count, model.enable, model.requests) == (0, False, 2)
    assert model.status == icm.STATUS_SNAP_ERR and model.tables[0] == before
    model.finish()
    assert model.count == 0, "nothing is left to finish after the error"

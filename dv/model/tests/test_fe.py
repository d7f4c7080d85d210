"""Front end and snapshot models: document examples and a chain from port samples to a peak."""
import numpy as np

from mgn_model import fe, firmware, gen, job, scenario, snap


def test_mode_decode():
    assert list(fe.decode([0, 1], [0, 0])) == [8, -8]
    assert list(fe.decode([0, 1, 2, 3], [1, 1, 1, 1])) == [4, 12, -12, -4]
    assert list(fe.decode([0x7, 0x8, 0xF], [3, 3, 3])) == [15, -15, -1]
    assert list(fe.decode([0xE], [1])) == [-12]


def test_snapshot_quantizer_example():
    assert list(snap.quantize([-20, -3, 0, 16], 16)) == [0b11, 0b10, 0b00, 0b01]
    assert snap.quantize([-128], 127)[0] == 0b11


def test_word_packing():
    i_codes = np.arange(8) % 4
    q_codes = (np.arange(8) + 1) % 4
    word = int(snap.pack_words(i_codes, q_codes)[0])
    for lane in range(8):
        assert (word >> (4 * lane)) & 3 == i_codes[lane]
        assert (word >> (4 * lane + 2)) & 3 == q_codes[lane]


def test_tick_phase_example():
    count = 60
    ones = np.ones(count, dtype=np.int64)
    out = fe.run_stream(ones, ones, 3 * ones, ones, fe.RATE_4M, first_tick=12)
    assert list(out.tick[:2]) == [14, 19] and list(out.gap[:2]) == [1, 0]
    out = fe.run_stream(ones, ones, 3 * ones, ones, fe.RATE_2M, first_tick=12)
    assert (out.tick % 10 == 9).all() and out.gap[0] == 1


def test_missing_sample_restarts():
    count = 50
    ones = np.ones(count, dtype=np.int64)
    valid = ones.copy()
    valid[20] = 0
    out = fe.run_stream(ones, ones, 3 * ones, valid, fe.RATE_20M)
    assert list(out.tick[out.gap == 1]) == [0, 21]
    assert 20 not in out.tick


def test_flush_on_fresh_entry_and_changing_writes_only():
    count = 60
    ones = np.ones(count, dtype=np.int64)
    valid = ones.copy()
    valid[20] = 0
    out = fe.run_stream(ones, ones, 3 * ones, valid, fe.RATE_20M, restarts=[30], flush_restarts=[40])
    assert list(out.tick[out.gap == 1]) == [0, 21, 30, 40]
    assert list(out.tick[out.flush == 1]) == [0, 40]
    assert not (out.flush & ~out.gap).any()


def test_flush_causes_add_up_until_next_output():
    count = 60
    ones = np.ones(count, dtype=np.int64)
    valid = ones.copy()
    valid[22] = 0
    # at 4.092 Msps the run of ticks 20 and 21 gives no output, so its flush cause waits for tick 24
    out = fe.run_stream(ones, ones, 3 * ones, valid, fe.RATE_4M, flush_restarts=[20])
    assert list(out.tick[out.gap == 1]) == [4, 24]
    assert list(out.tick[out.flush == 1]) == [4, 24]
    out = fe.run_stream(ones, ones, 3 * ones, valid, fe.RATE_4M, restarts=[20])
    assert list(out.tick[out.flush == 1]) == [4]


def test_window_start():
    assert snap.window_start(1234, 1239, 0) == 0
    assert snap.window_start(1240, 1239, 0) == 1
    assert snap.window_start(1229, 1239, 0) is None


def test_port_samples_to_peak():
    setup, code, chip_rate = scenario.aligned_test255(detector=firmware.DET_COH, passes=2,
                                                       scale=firmware.scale_word(0x7FF, 0x0AA))
    rng = np.random.default_rng(11)
    stream, point = scenario.signal(setup, code, chip_rate, rng, 50.0)
    stream.rate = gen.FS_FE
    stream.if_hz = 511.5e3
    desc = setup.descriptor()
    count = 10 * (2 * setup.n + 40)
    port = gen.front_end(stream, count, rng, bits=4)
    if_freq = int(round(511.5e3 / gen.FS_FE * 2**32))
    out = fe.run_stream(port.i, port.q, port.mode, port.valid, fe.RATE_2M, if_freq=if_freq, dc_shift=8)
    thresh = max(1, int(round(gen.SNAP_THRESHOLD * np.sqrt(np.mean(out.i.astype(float) ** 2)))))
    i_codes, q_codes = snap.job_samples(out, thresh, 0, firmware.RATE_2M)
    report = firmware.report_fields(job.run(desc, i_codes, q_codes).report)

    # the decimators delay the signal by 31 input samples, about three output samples
    peak = report["peaks"][0]
    assert peak["bin"] == 0
    assert (peak["point"] - point) % setup.n in (2, 3, 4)
    assert report["psnr"] > 10 * 256

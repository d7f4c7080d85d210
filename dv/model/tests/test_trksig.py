"""Tracking signals: power, code Doppler, L5 quadrature pilot, L2C data slots, rates."""
import numpy as np

from mgn_model import codes, trksig


def test_ca_power_and_code_doppler():
    signal = trksig.l1ca(3, cn0_dbhz=60.0, doppler=2500.0, drift=-40.0, code_phase=100.25)
    rate_hz = trksig.TICK_HZ
    x = trksig.baseband(signal, np.arange(20460), rate_hz)
    assert abs(np.mean(np.abs(x) ** 2) - 1e6 * 2.0 / rate_hz) < 1e-9
    ticks = np.array([0, int(trksig.TICK_HZ)])
    chips = signal.code_chips(ticks)
    expected = codes.CA_CHIP_RATE * (1.0 + (2500.0 - 20.0) / trksig.L1_HZ)
    assert abs(chips[1] - chips[0] - expected) < 1e-6


def test_l5_pilot_in_quadrature():
    signal = trksig.l5(5, cn0_dbhz=70.0, data=np.array([1, 0, 1]))
    ticks = np.arange(0, 20460 * 2)
    x = trksig.baseband(signal, ticks, trksig.TICK_HZ)
    chips = np.floor(signal.code_chips(ticks)).astype(np.int64)
    i5 = 1.0 - 2.0 * codes.l5(5)[chips % codes.L5_LENGTH]
    q5 = 1.0 - 2.0 * codes.l5(5, True)[chips % codes.L5_LENGTH]
    # first two periods: NH10 0 0 and NH20 0 0, data bit 1 on I5
    i_corr = np.sum(x * i5) / np.sum(np.abs(x))
    q_corr = np.sum(x * q5) / np.sum(np.abs(x))
    assert i_corr.real < -0.6 and abs(i_corr.imag) < 0.05
    assert q_corr.imag > 0.6 and abs(q_corr.real) < 0.05


def test_l2c_data_only_in_cm_slots():
    data = np.array([1])
    signal = trksig.l2c(1, data=data, cl_chips=2 * codes.CM_LENGTH, cn0_dbhz=70.0)
    ticks = np.arange(0, 2000)
    x = trksig.baseband(signal, ticks, trksig.TICK_HZ)
    chips = np.floor(signal.code_chips(ticks)).astype(np.int64)
    mux = codes.cm_cl(1, 2 * codes.CM_LENGTH)
    sign = np.sign(x.real) * (1.0 - 2.0 * mux[chips])
    assert np.all(sign[chips % 2 == 0] < 0)
    assert np.all(sign[chips % 2 == 1] > 0)


def test_stream_rates_and_ticks():
    rng = np.random.default_rng(4)
    signal = trksig.l1ca(1)
    for rate, spacing in ((trksig.RATE_20M, 1), (trksig.RATE_4M, 5), (trksig.RATE_2M, 10)):
        samples = trksig.stream_samples([signal], rate, 3, 203, rng)
        assert np.all(np.diff(samples.tick) == spacing)
        assert np.all(samples.tick % spacing == spacing - 1)
        assert samples.gap[0] == 1 and not samples.gap[1:].any()
        assert samples.i.min() >= -128 and samples.i.max() <= 127

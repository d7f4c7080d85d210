"""Bit-accurate engine arithmetic against NumPy and the rules of the engine document."""
import numpy as np
import pytest

from mgn_model import fft


def random_parts(rng, n, amplitude):
    return rng.integers(-amplitude, amplitude, n, endpoint=True), rng.integers(-amplitude, amplitude, n, endpoint=True)


@pytest.mark.parametrize("log2n", range(8, 14))
@pytest.mark.parametrize("inverse", (False, True))
def test_full_scaling_is_dft_over_n(log2n, inverse):
    rng = np.random.default_rng(log2n)
    n = 1 << log2n
    re, im = random_parts(rng, n, 20000)
    out = fft.frame(re, im, log2n, 0xFFFF, inverse)
    got_re, got_im = fft.natural(out, log2n)
    x = re + 1j * im
    exact = np.fft.ifft(x) if inverse else np.fft.fft(x) / n
    error = np.abs(got_re + 1j * got_im - exact)
    assert out.saturations == 0
    assert error.max() < 1.0 + 0.5 * log2n


@pytest.mark.parametrize("log2n", (8, 9, 11))
def test_no_scaling_small_input(log2n):
    rng = np.random.default_rng(1)
    n = 1 << log2n
    re, im = random_parts(rng, n, 8)
    out = fft.frame(re, im, log2n, 0, False)
    got_re, got_im = fft.natural(out, log2n)
    exact = np.fft.fft(re + 1j * im)
    assert out.saturations == 0

    # 15-bit twiddle roundings on small values grow with every unscaled stage
    assert np.abs(got_re + 1j * got_im - exact).max() < 1.5 * 2.0 ** (log2n / 2)


def test_output_order_is_bit_reversed():
    log2n = 8
    impulse = np.zeros(256, dtype=np.int64)
    impulse[1] = 16384
    out = fft.frame(impulse, np.zeros(256, dtype=np.int64), log2n, 0xFF, False)
    tone = np.round(64 * np.exp(-2j * np.pi * np.arange(256) / 256))
    position = fft.bit_reverse(np.arange(256), log2n)
    assert np.abs(out.re - tone.real[position]).max() <= 1
    assert np.abs(out.im - tone.imag[position]).max() <= 1


def test_twiddle_table():
    assert fft.QC[0] == 32767 and fft.QC[2048] == 0
    assert fft.twiddle(0, False) == (32767, 0)
    assert fft.twiddle(2048, False) == (0, -32767)
    assert fft.twiddle(2048, True) == (0, 32767)
    assert fft.twiddle(4096, False) == (-32767, 0)
    with pytest.raises(ValueError):
        fft.twiddle(6144, False)


def test_twiddle_indices_stay_below_quadrant_three():
    for log2n in range(8, 14):
        for stage in range(log2n):
            found = fft.twiddle_exponents(log2n, stage)
            if found:
                m, size = found
                assert (m * (8192 // size)).max() < 6144


def test_schedule_halvings_example():
    assert fft.schedule_halvings(0x0555, 11) == 6
    assert fft.schedule_halvings(0xFFFF, 8) == 8


def test_saturation_counts_complex_values():
    n = 256
    full = np.full(n, 32767)
    out = fft.frame(full, full, 8, 0, False)
    assert out.saturations > 0
    re, im, count = fft.saturate(np.array([40000, 1, -40000]), np.array([40000, 1, 0]))
    assert count == 2 and list(re) == [32767, 1, -32768]


def test_code_store_conjugate_saturates():
    n = 256
    re = np.zeros(n, dtype=np.int64)
    im = np.zeros(n, dtype=np.int64)
    im[0] = -32768
    code = fft.code_frame(re, im, 0, 8, 0)
    assert (code.im == 32767).all()
    assert code.saturations == n


def test_frame_maximum():
    assert fft.frame_maximum(np.array([0]), np.array([0])) == (0, 15)
    assert fft.frame_maximum(np.array([-1]), np.array([0])) == (0, 15)
    assert fft.frame_maximum(np.array([16384]), np.array([-3])) == (16386, 0)
    assert fft.frame_maximum(np.array([5]), np.array([-32768])) == (32767, 0)


def test_exponents_and_clamp():
    rng = np.random.default_rng(3)
    re, im = random_parts(rng, 256, 1000)
    code = fft.code_frame(re, im, 2, 8, 0x00FF)
    signal = fft.forward_frame(re, im, -3, 8, 0x00FF)
    out = fft.inverse_frame(signal, code, 0, 8, 0x00550000 | 0x00FF)
    assert code.exp == 2 + 8 and signal.exp == -3 + 8
    assert out.exp_raw == (signal.exp - signal.shift) + code.exp + 15 + 4
    clamped = fft.inverse_frame(signal, code, 0, 8, 0xFFFF0000 | 0x00FF)
    assert clamped.exp == min(clamped.exp_raw, 31)


def test_rotation_is_a_spectrum_shift():
    log2n = 8
    n = 256
    rng = np.random.default_rng(4)
    code_re, code_im = random_parts(rng, n, 16384)
    code = fft.code_frame(code_re, code_im, 0, log2n, 0xFF)
    data_re, data_im = random_parts(rng, n, 16384)
    signal = fft.forward_frame(data_re, data_im, 0, log2n, 0xFF)
    rot = fft.rotation(0xFFFF, 5, 1, log2n)
    assert rot == 4
    out = fft.inverse_frame(signal, code, rot, log2n, 0x00FF)
    got = np.zeros(n, dtype=np.complex128)
    got[out.idx] = out.re + 1j * out.im
    x = np.fft.fft(data_re + 1j * data_im) / n * 2.0**signal.shift
    c = np.conj(np.fft.fft(code_re + 1j * code_im) / n)
    exact = np.fft.ifft(np.roll(x, -rot) * c) * n / 32768.0
    assert np.abs(got - exact).max() < 0.005 * np.abs(exact).max()


def test_rotation_wraps_signed_fields():
    assert fft.rotation(0x8000, 0x7FFF, 0, 8) == 0
    assert fft.rotation(0x0000, 0x8000, 1, 13) == 0
    assert fft.rotation(0xFFFF, 0xFFFF, 2, 8) == 253


def test_batched_frames_match_single_frames():
    rng = np.random.default_rng(9)
    log2n, n = 9, 512
    scale = 0x00AA00FF
    code = fft.code_frame(*random_parts(rng, n, 16384), 0, log2n, scale)
    blocks = [random_parts(rng, n, int(amplitude)) for amplitude in (100, 5000, 32767)]
    exps = [-3, 0, -10]
    batch = fft.forward_frames(np.stack([b[0] for b in blocks]), np.stack([b[1] for b in blocks]), exps, log2n, scale)
    rows = [(i, rot) for i in range(3) for rot in (0, 7, 511)]
    outs = fft.inverse_frames(batch, code, rows, log2n, scale)
    for (i, rot), out in zip(rows, outs):
        signal = fft.forward_frame(blocks[i][0], blocks[i][1], exps[i], log2n, scale)
        assert (signal.shift, signal.exp, signal.saturations) == (batch[i].shift, batch[i].exp, batch[i].saturations)
        single = fft.inverse_frame(signal, code, rot, log2n, scale)
        assert np.array_equal(single.re, out.re) and np.array_equal(single.im, out.im)
        assert (single.exp, single.saturations) == (out.exp, out.saturations)

"""Codes against the published first chips, end states and register states."""
import numpy as np
import pytest

from mgn_model import cgen, codes


@pytest.mark.parametrize("prn", range(1, 33))
def test_ca_first_chips(prn):
    code = codes.ca(prn)
    assert codes.first_chips_octal(code) == codes.CA_FIRST_CHIPS[prn - 1]
    assert np.array_equal(code, codes.ca_phase_select(prn))


def test_ca_balance_and_correlation():
    first = codes.to_replica(codes.ca(1))
    assert abs(first.sum()) == 1
    other = codes.to_replica(codes.ca(2))
    cross = np.real(np.fft.ifft(np.fft.fft(first) * np.conj(np.fft.fft(other))))
    assert set(np.round(cross).astype(int)) <= {-65, -1, 63}


@pytest.mark.parametrize("prn", range(1, 38))
def test_l5_xb_states(prn):
    assert codes.bits_value(codes.l5_xb_init(prn)) == codes.L5_XB[prn - 1][2]
    assert codes.bits_value(codes.l5_xb_init(prn, quadrature=True)) == codes.L5_XB[prn - 1][3]


@pytest.mark.parametrize("prn", range(1, 38))
def test_cm_end_state(prn):
    _, end = codes.l2c_galois(codes.L2C_STATES[prn - 1][0], codes.CM_LENGTH - 1)
    assert end == codes.L2C_STATES[prn - 1][2]


@pytest.mark.parametrize("prn", (1, 19, 37))
def test_cl_end_state(prn):
    _, end = codes.l2c_galois(codes.L2C_STATES[prn - 1][1], codes.CL_LENGTH - 1)
    assert end == codes.L2C_STATES[prn - 1][3]


def test_nh_codes():
    assert len(codes.NH10) == 10 and len(codes.NH20) == 20
    assert "".join(map(str, codes.NH10)) == "0000110101"
    assert "".join(map(str, codes.NH20)) == "00000100110101001110"


def test_test_codes_are_maximal():
    for code, length in ((codes.test127(), 127), (codes.test255(), 255)):
        assert len(code) == length
        replica = codes.to_replica(code)
        correlation = np.real(np.fft.ifft(np.fft.fft(replica) * np.conj(np.fft.fft(replica))))
        assert round(correlation[0]) == length
        assert np.allclose(correlation[1:], -1.0)


def test_generator_fields_match_the_cgen_examples():
    ca = cgen.ca_fields(1)
    assert (ca["g1_taps"], ca["g1_init"], ca["g2_taps"], ca["g2_init"]) == (0x204, 0x3FF, 0x3A6, 0x0DF)
    l5 = cgen.l5_fields(1)
    assert (l5["g1_taps"], l5["g1_init"], l5["g2_taps"], l5["g2_init"]) == (0x1B00, 0x1FFF, 0x18ED, 0x04EA)
    assert l5["overlay"] & 0x3FF == sum(bit << k for k, bit in enumerate(codes.NH10))
    assert cgen.l2c_fields(1)["g1_taps"] == 0x494953C
    assert cgen.test127_fields()["g1_taps"] == 0x60
    assert cgen.test255_fields()["g1_taps"] == 0xB8


@pytest.mark.parametrize("prn", range(1, 33))
def test_generator_ca(prn):
    assert np.array_equal(cgen.Generator(cgen.ca_fields(prn)).chips(0, 1023), codes.ca(prn))


@pytest.mark.parametrize("prn", (1, 2, 17, 37))
def test_generator_l5(prn):
    for quadrature in (False, True):
        generator = cgen.Generator(cgen.l5_fields(prn, quadrature))
        assert np.array_equal(generator.chips(0, codes.L5_LENGTH), codes.l5(prn, quadrature))


def test_generator_l5_overlay():
    generator = cgen.Generator(cgen.l5_fields(3))
    first_chips = np.arange(12) * codes.L5_LENGTH
    bits = [int(generator.overlay_bits(int(chip), 1)[0]) for chip in first_chips]
    assert bits == list(codes.NH10) + list(codes.NH10[:2])


@pytest.mark.parametrize("prn", (1, 20))
def test_generator_l2c(prn):
    cm_only = cgen.Generator(cgen.l2c_fields(prn, cgen.L2C_CM), cgen.L2C_CM)
    assert np.array_equal(cm_only.chips(0, codes.CM_LENGTH), codes.cm(prn))
    cl_only = cgen.Generator(cgen.l2c_fields(prn, cgen.L2C_CL), cgen.L2C_CL)
    assert np.array_equal(cl_only.chips(0, 40000), codes.cl(prn)[:40000])
    both = cgen.Generator(cgen.l2c_fields(prn), cgen.L2C_BOTH)
    assert np.array_equal(both.chips(0, 60000), codes.cm_cl(prn, 30000))


def test_generator_cl_rollover():
    both = cgen.Generator(cgen.l2c_fields(1), cgen.L2C_BOTH)
    period = 2 * codes.CL_LENGTH
    assert np.array_equal(both.chips(period - 6, 12), np.concatenate([both.chips(period - 6, 6), both.chips(0, 6)]))
    assert np.array_equal(both.chips(period, 20), codes.cm_cl(1, 10))

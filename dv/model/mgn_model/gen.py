"""IF sample generator for the two front-end streams and the snapshot format."""
from dataclasses import dataclass, field

import numpy as np

from . import boc

FS_FE = 20.46e6
RATE_HZ = {0: 2.046e6, 1: 4.092e6, 2: 20.46e6}
CARRIER_HZ = {0: 1575.42e6, 1: 1227.60e6, 2: 1176.45e6}

# Uniform quantizer step for a Gaussian input, in units of its standard deviation,
# per number of bits (optimum steps after Max, 1960). One bit needs none.
AGC_STEP = {1: 1.0, 2: 0.9957, 3: 0.5860, 4: 0.3352}

# 2-bit snapshot threshold in units of the standard deviation
SNAP_THRESHOLD = 0.9957


@dataclass
class Satellite:
    """One ranging signal as received.

    ``code`` holds 0/1 chips. ``code_phase`` is the code chip (fractional) at sample 0,
    and the code Doppler follows the carrier Doppler through ``carrier_hz``.
    ``data`` holds one bit per ``data_periods`` code periods, and ``overlay`` one bit
    per code period, both starting with the code period that contains chip 0. With
    ``data_chips`` set, a data bit lasts that many chips instead, and with ``data_slot``
    set to 0 or 1 the data flip only the chips of that parity (the CM slots of an L2C
    multiplex are 0).
    ``boc_k`` half-periods of a square subcarrier per chip (cosine-phased with
    ``boc_cos``) multiply every chip, or ``mboc`` names an MBOC waveform instead
    ("cboc", "tmboc" or "qmboc").
    """

    code: np.ndarray
    chip_rate: float = 1.023e6
    carrier_hz: float = CARRIER_HZ[0]
    cn0_dbhz: float = 45.0
    doppler: float = 0.0
    drift: float = 0.0
    code_phase: float = 0.0
    carrier_phase: float = 0.0
    data: np.ndarray = None
    data_periods: int = 20
    data_chips: int = None
    data_slot: int = None
    overlay: tuple = None
    coupled: bool = True
    boc_k: int = 0
    boc_cos: bool = False
    mboc: str = None
    mboc_pilot: bool = True


@dataclass
class Tone:
    """CW interference, power in dB relative to the noise power of the stream.

    The frequency moves by ``drift`` Hz/s, and the tone is present from ``start`` to
    ``stop`` seconds when these are given.
    """

    freq: float
    power_db: float
    phase: float = 0.0
    drift: float = 0.0
    start: float = None
    stop: float = None


@dataclass
class Stream:
    """One complex stream at ``rate`` samples per second."""

    rate: float = FS_FE
    if_hz: float = 0.0
    satellites: list = field(default_factory=list)
    tones: list = field(default_factory=list)
    noise: bool = True


def noise_density(rate):
    """N0 for complex noise of unit variance per component at this rate."""
    return 2.0 / rate


def satellite_chips(sat, t):
    """Code chip position (fractional, unwrapped) at times t."""
    phase = sat.code_phase + sat.chip_rate * t
    if sat.coupled:
        phase = phase + sat.chip_rate * (sat.doppler * t + 0.5 * sat.drift * t * t) / sat.carrier_hz
    return phase


def satellite_baseband(sat, t, if_hz, rate):
    """Complex signal of one satellite at times t, noise density as noise_density(rate)."""
    length = len(sat.code)
    chips = satellite_chips(sat, t)
    whole = np.floor(chips).astype(np.int64)
    symbol = 1.0 - 2.0 * sat.code[np.mod(whole, length)].astype(np.float64)
    if sat.boc_k or sat.mboc:
        symbol = symbol * boc.spreading(whole, chips - whole, sat.boc_k, sat.boc_cos, sat.mboc, sat.mboc_pilot)

    period = np.floor_divide(whole, length)
    if sat.overlay is not None:
        overlay = np.asarray(sat.overlay, dtype=np.int64)
        symbol *= 1.0 - 2.0 * overlay[np.mod(period, len(overlay))]
    if sat.data is not None:
        data = np.asarray(sat.data, dtype=np.int64)
        if sat.data_chips:
            index = np.floor_divide(whole, sat.data_chips)
        else:
            index = np.floor_divide(period, sat.data_periods)
        flip = 1.0 - 2.0 * data[np.mod(index, len(data))]
        if sat.data_slot is not None:
            flip = np.where(np.mod(whole, 2) == sat.data_slot, flip, 1.0)
        symbol *= flip

    amplitude = np.sqrt(10.0 ** (sat.cn0_dbhz / 10.0) * noise_density(rate))
    cycles = sat.carrier_phase + (if_hz + sat.doppler) * t + 0.5 * sat.drift * t * t
    return amplitude * symbol * np.exp(2j * np.pi * np.mod(cycles, 1.0))


def cnav_symbols(bits):
    """Rate 1/2 convolutional code of CNAV: constraint length 7, G1 = 171 and G2 = 133
    (octal, most significant tap on the newest bit), the G1 symbol first."""
    state = 0
    out = []
    for bit in bits:
        state = (state >> 1) | (int(bit) << 6)
        out.append(bin(state & 0o171).count("1") & 1)
        out.append(bin(state & 0o133).count("1") & 1)
    return np.array(out, dtype=np.uint8)


def baseband(stream, count, rng, start=0):
    """Complex float samples start .. start+count-1 of a stream."""
    t = (start + np.arange(count)) / stream.rate
    x = np.zeros(count, dtype=np.complex128)
    if stream.noise:
        x += rng.standard_normal(count) + 1j * rng.standard_normal(count)
    for sat in stream.satellites:
        x += satellite_baseband(sat, t, stream.if_hz, stream.rate)
    for tone in stream.tones:
        amplitude = np.sqrt(2.0 * 10.0 ** (tone.power_db / 10.0))
        cycles = tone.phase + (stream.if_hz + tone.freq) * t + 0.5 * tone.drift * t * t
        on = np.ones(count, dtype=bool)
        if tone.start is not None:
            on &= t >= tone.start
        if tone.stop is not None:
            on &= t < tone.stop
        x += np.where(on, amplitude * np.exp(2j * np.pi * np.mod(cycles, 1.0)), 0.0)
    return x


def agc_step(x, bits):
    """Quantizer step that puts the measured level at the optimum for this width."""
    sigma = np.sqrt(np.mean(np.abs(x) ** 2) / 2.0)
    return AGC_STEP[bits] * sigma


def quantize(values, bits, step):
    """Uniform mid-rise quantizer: integer codes -2^(b-1) .. 2^(b-1)-1 for level (2v+1)*step/2."""
    top = 2 ** (bits - 1)
    return np.clip(np.floor(values / step), -top, top - 1).astype(np.int64)


def port_value(codes):
    """Quantizer code as it sits on the 4-bit port, two's complement, low bits significant."""
    return np.asarray(codes, dtype=np.int64) & 0xF


@dataclass
class FrontEndSamples:
    """Raw samples of one stream on clk_fe, ready for the port or the sample file."""

    i: np.ndarray
    q: np.ndarray
    mode: np.ndarray
    valid: np.ndarray


def front_end(stream, count, rng, bits=4, step=None, gaps=None, start=0):
    """4-bit I/Q port samples of one stream at 20.46 Msps.

    ``gaps`` is a list of (first, length) cycle ranges where valid is low.
    """
    if stream.rate != FS_FE:
        raise ValueError("front-end samples are generated at 20.46 Msps")
    x = baseband(stream, count, rng, start)
    if step is None:
        step = agc_step(x, bits)
    valid = np.ones(count, dtype=np.int64)
    for first, length in gaps or ():
        valid[first : first + length] = 0
    i = np.where(valid == 1, port_value(quantize(x.real, bits, step)), 0)
    q = np.where(valid == 1, port_value(quantize(x.imag, bits, step)), 0)
    mode = np.where(valid == 1, bits - 1, 0)
    return FrontEndSamples(i=i, q=q, mode=mode, valid=valid)


def player_field(stream):
    """Player field per cycle: {valid, 0, mode[1:0], q[3:0], i[3:0]}."""
    return (stream.valid << 11) | (stream.mode << 8) | (stream.q << 4) | stream.i


def write_sample_file(path, a, b):
    """One line per clk_fe cycle with the stream A field, a space and the stream B field.

    Each field is three hex digits holding {valid, 0, mode[1:0], q[3:0], i[3:0]}.
    """
    field_a = player_field(a)
    field_b = player_field(b)
    with open(path, "w") as handle:
        handle.write("".join(f"{int(x):03x} {int(y):03x}\n" for x, y in zip(field_a, field_b)))


def read_sample_file(path):
    fields = np.array([[int(part, 16) for part in line.split()] for line in open(path) if line.strip()])

    def stream(column):
        words = fields[:, column].astype(np.int64)
        return FrontEndSamples(
            i=words & 0xF,
            q=(words >> 4) & 0xF,
            mode=(words >> 8) & 0x3,
            valid=(words >> 11) & 0x1,
        )

    return stream(0), stream(1)


def idle(count):
    zero = np.zeros(count, dtype=np.int64)
    return FrontEndSamples(i=zero, q=zero.copy(), mode=zero.copy(), valid=zero.copy())


def snap_quantize(values, threshold):
    """2-bit snapshot code: bit 1 sign (1 negative), bit 0 magnitude (1 for |x| >= threshold)."""
    sign = (values < 0).astype(np.int64)
    magnitude = (np.abs(values) >= threshold).astype(np.int64)
    return (sign << 1) | magnitude


def snap_level(codes):
    """Snapshot code to its level: +-1 or +-3."""
    codes = np.asarray(codes, dtype=np.int64)
    level = np.where(codes & 1, 3, 1)
    return np.where(codes & 2, -level, level)


def snapshot(stream, count, rng, start=0, threshold=None):
    """2+2-bit samples of a stream at its own rate, the input of both model layers.

    The quantizer works on the stream straight from the generator, with the noise
    bandwidth equal to the rate, which stands in for the front end's decimation.
    Returns the I and Q codes and the threshold used.
    """
    x = baseband(stream, count, rng, start)
    if threshold is None:
        threshold = SNAP_THRESHOLD * np.sqrt(np.mean(np.abs(x) ** 2) / 2.0)
    return snap_quantize(x.real, threshold), snap_quantize(x.imag, threshold), threshold


def snap_complex(i_codes, q_codes):
    return snap_level(i_codes) + 1j * snap_level(q_codes)

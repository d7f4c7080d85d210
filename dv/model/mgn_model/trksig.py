"""Tracking signals: L1 C/A, L2C CM/CL, L5 I5/Q5 and test codes on both streams."""
from dataclasses import dataclass, field

import numpy as np

from . import boc, codes, fe, gen

TICK_HZ = gen.FS_FE
RATE_20M, RATE_4M, RATE_2M = fe.RATE_20M, fe.RATE_4M, fe.RATE_2M
RATE_DECIMATION = {RATE_20M: 1, RATE_4M: 5, RATE_2M: 10}
L1_HZ, L2_HZ, L5_HZ = gen.CARRIER_HZ[0], gen.CARRIER_HZ[1], gen.CARRIER_HZ[2]


@dataclass
class Component:
    """One code on the carrier.

    ``quadrature`` puts it on the Q axis (multiplied by j). ``data_mask`` marks the
    chips that carry the data bit (for the CM slots of the L2C multiplex); None means
    every chip. Overlay and data bits change every ``overlay_chips`` and
    ``data_chips`` chips, counted from chip 0 of the code.
    """

    code: np.ndarray
    share: float = 1.0
    quadrature: bool = False
    overlay: tuple = None
    overlay_chips: int = 0
    data: np.ndarray = None
    data_chips: int = 0
    data_mask: np.ndarray = None
    boc_k: int = 0
    boc_cos: bool = False
    mboc: str = None
    mboc_pilot: bool = True


@dataclass
class Signal:
    """One satellite as received. Phases are given at tick 0."""

    components: list
    chip_rate: float
    carrier_hz: float
    cn0_dbhz: float = 45.0
    doppler: float = 0.0
    drift: float = 0.0
    code_phase: float = 0.0
    carrier_phase: float = 0.0
    cut_tick: int = None
    extra: dict = field(default_factory=dict)

    def code_chips(self, ticks):
        """Code position in chips (unwrapped) at these ticks, code Doppler coupled to the carrier."""
        t = np.asarray(ticks, dtype=np.float64) / TICK_HZ
        offset = self.doppler * t + 0.5 * self.drift * t * t
        return self.code_phase + self.chip_rate * (t + offset / self.carrier_hz)

    def carrier_cycles(self, ticks):
        t = np.asarray(ticks, dtype=np.float64) / TICK_HZ
        return self.carrier_phase + self.doppler * t + 0.5 * self.drift * t * t

    def doppler_at(self, tick):
        return self.doppler + self.drift * tick / TICK_HZ

    def chip_rate_at(self, tick):
        return self.chip_rate * (1.0 + self.doppler_at(tick) / self.carrier_hz)


def _symbols(component, chips):
    whole = np.floor(chips).astype(np.int64)
    length = len(component.code)
    position = np.mod(whole, length)
    symbol = 1.0 - 2.0 * component.code[position].astype(np.float64)
    if component.boc_k or component.mboc:
        symbol = symbol * boc.spreading(whole, chips - whole, component.boc_k, component.boc_cos, component.mboc,
                                        component.mboc_pilot)
    if component.overlay is not None:
        overlay = np.asarray(component.overlay, dtype=np.int64)
        period = np.floor_divide(whole, component.overlay_chips)
        symbol *= 1.0 - 2.0 * overlay[np.mod(period, len(overlay))]
    if component.data is not None:
        data = np.asarray(component.data, dtype=np.int64)
        bit = 1.0 - 2.0 * data[np.mod(np.floor_divide(whole, component.data_chips), len(data))]
        if component.data_mask is not None:
            bit = np.where(component.data_mask[position], bit, 1.0)
        symbol *= bit
    return symbol


def baseband(signal, ticks, rate_hz):
    """Complex signal at these ticks, for unit-variance noise per component at rate_hz."""
    ticks = np.asarray(ticks, dtype=np.int64)
    chips = signal.code_chips(ticks)
    x = np.zeros(len(ticks), dtype=np.complex128)
    for component in signal.components:
        value = np.sqrt(component.share) * _symbols(component, chips)
        x += 1j * value if component.quadrature else value
    amplitude = np.sqrt(10.0 ** (signal.cn0_dbhz / 10.0) * gen.noise_density(rate_hz))
    cycles = signal.carrier_cycles(ticks)
    x *= amplitude * np.exp(2j * np.pi * np.mod(cycles, 1.0))
    if signal.cut_tick is not None:
        x[ticks >= signal.cut_tick] = 0.0
    return x


# Standard signals

def l1ca(prn, data=None, **kwargs):
    """C/A with 50 bps data, one bit per 20 code periods."""
    component = Component(code=codes.ca(prn), data=data, data_chips=20 * codes.CA_LENGTH)
    return Signal(components=[component], chip_rate=codes.CA_CHIP_RATE, carrier_hz=L1_HZ, **kwargs)


def l2c(prn, data=None, cl_chips=None, **kwargs):
    """CM (with data, one symbol per 20 ms CM period) and CL multiplexed chip by chip."""
    mux = codes.cm_cl(prn, cl_chips)
    mask = np.zeros(len(mux), dtype=bool)
    mask[0::2] = True
    component = Component(code=mux, data=data, data_chips=2 * codes.CM_LENGTH, data_mask=mask)
    return Signal(components=[component], chip_rate=2 * codes.L2C_CHIP_RATE, carrier_hz=L2_HZ, **kwargs)


def l5(prn, data=None, **kwargs):
    """I5 with NH10 and 100 sps symbols, Q5 pilot with NH20, equal power."""
    i5 = Component(code=codes.l5(prn), share=0.5, overlay=codes.NH10, overlay_chips=codes.L5_LENGTH,
                   data=data, data_chips=10 * codes.L5_LENGTH)
    q5 = Component(code=codes.l5(prn, True), share=0.5, quadrature=True, overlay=codes.NH20,
                   overlay_chips=codes.L5_LENGTH)
    return Signal(components=[i5, q5], chip_rate=codes.L5_CHIP_RATE, carrier_hz=L5_HZ, **kwargs)


def short_code(code, chip_rate=codes.CA_CHIP_RATE, carrier_hz=L1_HZ, data=None, data_periods=20,
               overlay=None, **kwargs):
    """A test code (127 or 255 chips) with data and overlay on code periods."""
    length = len(code)
    component = Component(code=np.asarray(code, dtype=np.uint8), overlay=overlay, overlay_chips=length,
                          data=data, data_chips=data_periods * length)
    return Signal(components=[component], chip_rate=chip_rate, carrier_hz=carrier_hz, **kwargs)


def memory_code(code, boc_k=2, boc_cos=False, overlay=None, chip_rate=codes.CA_CHIP_RATE, carrier_hz=L1_HZ,
                mboc=None, **kwargs):
    """A memory code (pilot) with its overlay, one overlay bit per code period."""
    code = np.asarray(code, dtype=np.uint8)
    component = Component(code=code, overlay=None if overlay is None else tuple(int(b) for b in overlay),
                          overlay_chips=len(code), boc_k=boc_k, boc_cos=boc_cos, mboc=mboc)
    return Signal(components=[component], chip_rate=chip_rate, carrier_hz=carrier_hz, **kwargs)


def mboc_signal(kind, seed, length=None, **kwargs):
    """MBOC pilot and BOC(1,1) data of one satellite, with the pilot's share of the power.

    E1 (CBOC) splits the power evenly, L1C (TMBOC) and B1C (QMBOC) give the pilot three quarters.
    """
    length = length or (boc.E1_LENGTH if kind == "cboc" else boc.L1C_LENGTH)
    pilot_share = 0.5 if kind == "cboc" else 0.75
    pilot = Component(code=boc.random_chips(length, seed), share=pilot_share, mboc=kind)
    data = Component(code=boc.random_chips(length, seed + 1), share=1.0 - pilot_share, quadrature=kind != "cboc",
                     mboc="cboc" if kind == "cboc" else None, mboc_pilot=False, boc_k=0 if kind == "cboc" else 2)
    return Signal(components=[pilot, data], chip_rate=codes.CA_CHIP_RATE, carrier_hz=L1_HZ, **kwargs)


# Streams at the tracking input

def stream_ticks(rate, first_tick, last_tick):
    """Ticks in [first_tick, last_tick) that carry a sample at this stream rate."""
    ticks = np.arange(first_tick, last_tick, dtype=np.int64)
    decimation = RATE_DECIMATION[rate]
    return ticks[ticks % decimation == decimation - 1]


@dataclass
class StreamSamples:
    tick: np.ndarray
    i: np.ndarray
    q: np.ndarray
    gap: np.ndarray


def stream_samples(signals, rate, first_tick, last_tick, rng, sigma=16.0, noise=True):
    """8-bit samples as the front end hands them to tracking, noise sigma in LSB.

    The noise bandwidth equals the stream rate, standing in for the decimation
    filters. The first sample carries the gap flag, as after a restart.
    """
    ticks = stream_ticks(rate, first_tick, last_tick)
    rate_hz = TICK_HZ / RATE_DECIMATION[rate]
    x = np.zeros(len(ticks), dtype=np.complex128)
    if noise:
        x += rng.standard_normal(len(ticks)) + 1j * rng.standard_normal(len(ticks))
    for signal in signals:
        x += baseband(signal, ticks, rate_hz)
    i = np.clip(np.round(x.real * sigma), -128, 127).astype(np.int64)
    q = np.clip(np.round(x.imag * sigma), -128, 127).astype(np.int64)
    gap = np.zeros(len(ticks), dtype=np.int64)
    if len(gap):
        gap[0] = 1
    return StreamSamples(tick=ticks, i=i, q=q, gap=gap)


def port_samples(signals, count, rng, bits=4, first_tick=0, step=None, noise=True):
    """4-bit port samples of one stream at 20.46 Msps for the top level (no IF).

    Returns gen.FrontEndSamples and the quantizer step, so that a later block of
    the same stream can reuse the step.
    """
    ticks = first_tick + np.arange(count, dtype=np.int64)
    x = np.zeros(count, dtype=np.complex128)
    if noise:
        x += rng.standard_normal(count) + 1j * rng.standard_normal(count)
    for signal in signals:
        x += baseband(signal, ticks, TICK_HZ)
    if step is None:
        step = gen.agc_step(x, bits)
    i = gen.port_value(gen.quantize(x.real, bits, step))
    q = gen.port_value(gen.quantize(x.imag, bits, step))
    ones = np.ones(count, dtype=np.int64)
    return gen.FrontEndSamples(i=i, q=q, mode=(bits - 1) * ones, valid=ones), step

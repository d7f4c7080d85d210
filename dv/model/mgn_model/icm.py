"""Interference monitor: MCDD lag products, tone spectrum, tone table and excision ranges."""
import numpy as np

from . import cgen, floatmodel

LAGS = 1022
SPECTRUM_POINTS = 1024
TONES = 4


# floating-point layer

def lag_products(x, lags=LAGS):
    """Omega(m) = sum over k >= m of x(k) conj(x(k - m)), m = 1 .. lags."""
    x = np.asarray(x, dtype=np.complex128)
    size = 1 << int(np.ceil(np.log2(len(x) + lags + 1)))
    spectrum = np.fft.fft(x, size)
    circular = np.fft.ifft(spectrum * np.conj(spectrum))
    return circular[1:lags + 1]


def tone_spectrum(omega, points=SPECTRUM_POINTS):
    """FFT over lag of Omega(m) placed at index m (index 0 and the tail are zero)."""
    padded = np.zeros(points, dtype=np.complex128)
    padded[1:len(omega) + 1] = omega
    return np.fft.fft(padded)


def bin_frequency(k, rate_hz, points=SPECTRUM_POINTS):
    """A tone at f turns every lag product by 2 pi f / rate, so it lands in bin f / rate x points."""
    k = np.asarray(k)
    return np.where(k >= points // 2, k - points, k) * rate_hz / points


def frequency_bin(freq, rate_hz, points=SPECTRUM_POINTS):
    return int(np.round(freq / rate_hz * points)) % points


def find_tones(spectrum, threshold, tones=TONES, guard=2):
    """Largest local peaks of |spectrum| above threshold, strongest first, as (bin, magnitude)."""
    magnitude = np.abs(spectrum)
    points = len(magnitude)
    found = []
    left = np.roll(magnitude, 1)
    right = np.roll(magnitude, -1)
    candidates = np.nonzero((magnitude >= left) & (magnitude > right) & (magnitude > threshold))[0]
    for k in candidates[np.argsort(-magnitude[candidates])]:
        if all(min((k - j) % points, (j - k) % points) > guard for j, _ in found):
            found.append((int(k), float(magnitude[k])))
        if len(found) == tones:
            break
    return found


def excision_bins(tone_hz, carrier_hz, carrier_rate, block_seconds, job_seconds, n, half_width=1):
    """Bins of the signal spectrum that a tone occupies during a job.

    The tone sits at (f_tone - f_carrier) x block duration bins. The job carrier moves by
    carrier_rate x job_seconds over the job, so the range is widened by that many bins.
    """
    centre = (tone_hz - carrier_hz) * block_seconds
    spread = abs(carrier_rate) * job_seconds * block_seconds
    first = int(np.floor(centre - spread)) - half_width
    last = int(np.ceil(centre + spread)) + half_width
    return np.arange(first, last + 1) % n


def excised_run(desc, samples, zero_bins, l2c_sel=cgen.L2C_BOTH, detectors=("pcnd",)):
    """Floating-point grids with the given signal spectrum bins zeroed before every product."""
    job = floatmodel.FloatJob.from_descriptor(desc)
    names = ("gen_mode", "g1_len", "g2_len", "g1_taps", "g1_init", "g2_taps", "g2_init",
             "gen_len", "g1_reset", "ovl_len", "ovl_en", "overlay")
    from .firmware import unpack

    generator = cgen.Generator({name: unpack(desc, name) for name in names}, l2c_sel)
    code_spectrum = np.conj(np.fft.fft(floatmodel.replica(job, generator)))
    mask = np.ones(job.n)
    mask[np.asarray(zero_bins, dtype=np.int64) % job.n] = 0.0
    bins = job.nrot * job.nsub
    shape = (job.planes, bins, job.n)
    power = np.zeros(shape)
    coherent = np.zeros(shape, dtype=np.complex128)
    for p in range(job.passes):
        for h in range(job.planes):
            for s in range(job.nsub):
                spectrum = np.fft.fft(floatmodel.block(job, samples, p, h, s)) * mask
                for r in range(job.nrot):
                    b = r * job.nsub + s
                    rot = floatmodel.rotation(job, r) % job.n
                    y = np.fft.ifft(np.roll(spectrum, -rot) * code_spectrum)
                    y = np.roll(y, -floatmodel.offset(job, b, p))
                    power[h, b] += np.abs(y) ** 2
                    coherent[h, b] += y
    window = job.n if job.win_len == 0 else job.win_len
    points = (job.win_start + np.arange(window)) % job.n
    grids = {"pcnd": power, "coherent": np.abs(coherent) ** 2}
    return {name: grids[name][:, :, points] for name in detectors}, points, job

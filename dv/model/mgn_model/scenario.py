"""Ready-made signal and job pairs for the model tests and the statistical runs."""
import numpy as np

from . import cgen, codes, firmware, floatmodel, gen, job

FS_2M = gen.RATE_HZ[firmware.RATE_2M]


def aligned_test255(log2n=11, **job_fields):
    """255-chip code whose period is exactly N samples at 2.046 Msps (no resampling loss)."""
    n = 1 << log2n
    chip_rate = 255 * FS_2M / n
    fields = dict(
        code_length=255, chip_rate=chip_rate, rate=firmware.RATE_2M, log2n=log2n,
        generator=cgen.test255_fields(), excl_points=n // 255 + 1, excl_bins=1,
    )
    fields.update(job_fields)
    return firmware.Job(**fields), codes.test255(), chip_rate


def ca_job(prn, log2n=11, **job_fields):
    fields = dict(code_length=1023, rate=firmware.RATE_2M, log2n=log2n, generator=cgen.ca_fields(prn),
                  excl_points=3, excl_bins=1)
    fields.update(job_fields)
    return firmware.Job(**fields), codes.ca(prn), codes.CA_CHIP_RATE


def signal(job, code, chip_rate, rng, cn0, doppler=0.0, drift=0.0, data=None, data_periods=20, on_grid=True):
    """A stream with one satellite at a random code phase (on a point when on_grid) and carrier phase."""
    n = job.n
    length = len(code)
    point = int(rng.integers(0, n))
    phase = point * length * job.periods_per_block / n if on_grid else float(rng.random() * length)
    sat = gen.Satellite(
        code=code, chip_rate=chip_rate, carrier_hz=job.carrier_hz, cn0_dbhz=cn0, doppler=doppler, drift=drift,
        code_phase=phase, carrier_phase=float(rng.random()), data=data, data_periods=data_periods,
    )
    return gen.Stream(rate=job.rate_hz, satellites=[sat]), (-point) % n


def float_psnr(job, stream, rng, detectors=("coherent",), cell=None):
    """Float-layer PSNR (linear ratio) of each detector and the peak cell, on fresh snapshot samples.

    With a cell given, its value stands in for the peak.
    """
    desc = job.descriptor()
    i_codes, q_codes, samples = floatmodel.snapshot_samples(stream, desc, rng)
    grids, points, fjob = floatmodel.run(desc, samples, detectors=detectors)
    out = {}
    for name, grid in grids.items():
        _, peak, ratio = floatmodel.psnr(grid, points, fjob.n, job.excl_points, job.excl_bins, cell)
        out[name] = (ratio, peak)
    return out, (i_codes, q_codes, samples)


def coherent_snr(cn0, seconds, threshold=gen.SNAP_THRESHOLD):
    """Post-correlation SNR of a coherent sum over 2-bit samples."""
    return 10.0 ** (cn0 / 10.0) * seconds * floatmodel.quantization_efficiency(threshold)


def db(value):
    return 10.0 * np.log10(value)


def job_from_ports(desc, port, if_freq=0, dc_shift=0, thresh=16, first_tick=0):
    """Bit-accurate job result from the port samples of the job's stream.

    The port samples start at tick first_tick right after a reset, so the first one is
    a fresh entry, and the stream runs at the job's rate through one session.
    """
    from . import fe, snap

    rate = firmware.unpack(desc, "rate")
    out = fe.run_stream(port.i, port.q, port.mode, port.valid, rate, if_freq=if_freq, dc_shift=dc_shift,
                        first_tick=first_tick)
    i_codes, q_codes = snap.job_samples(out, thresh, firmware.unpack(desc, "start_tick"), rate)
    return job.run(desc, i_codes, q_codes)

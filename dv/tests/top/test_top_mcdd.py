"""MCDD jobs through the top: NH20 and NH10 overlay phases at residual carriers, bit-exact to the model."""
import os

import cocotb

from test_top_gpc import nh_run

LONG = os.environ.get("MGN_LONG") == "1"


@cocotb.test()
async def mcdd_nh20_phases(tb):
    """MCDD on NH20 at a 50 Hz residual carrier: two phase offsets (all 20, and 0 and 250 Hz, with MGN_LONG=1)."""
    for residual in ((0.0, 50.0, 250.0) if LONG else (50.0,)):
        await nh_run(tb, 20, residual, range(20) if LONG else (0, 13), seed_offset=int(residual))


@cocotb.test()
async def mcdd_nh10_phases(tb):
    """MCDD on NH10: one phase offset at 250 Hz (every phase at 0, 50 and 250 Hz with MGN_LONG=1)."""
    for residual in ((0.0, 50.0, 250.0) if LONG else (250.0,)):
        await nh_run(tb, 10, residual, range(10) if LONG else (8,), seed_offset=int(residual) + 1)

"""MCDD jobs on NH20 through the top: overlay phases at a residual carrier and blocks across a bit edge."""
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
async def mcdd_nh_transition_mid_block(tb):
    """Every block straddles an NH20 bit edge: results bit-exact to the model."""
    await nh_run(tb, 20, 50.0, (4,), straddle=True, seed_offset=7)

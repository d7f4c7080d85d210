"""Tick order of doc/interface.rst (Tick order), as rtl/include/mgn_tick.vh has it.

A tick counts modulo 2^48. Tick a is at or after tick b when (a - b) mod 2^48 is below 2^47,
which is the true order while the two lie less than 2^47 ticks apart. Every function takes
Python integers or numpy int64 arrays.
"""
import numpy as np

TICK_BITS = 48
TICK_MODULUS = 1 << TICK_BITS
TICK_HALF = 1 << (TICK_BITS - 1)
TICK_MASK = TICK_MODULUS - 1
# 2^48 modulo 10: a step across the wrap that stays on the 9-modulo-10 grid moves on by this
GRID_WRAP_STEP = TICK_MODULUS % 10


def wrap(tick):
    """The 48-bit value of a tick."""
    return tick & TICK_MASK


def diff(a, b):
    """a - b as a signed distance, from -2^47 to 2^47 - 1."""
    return ((a - b + TICK_HALF) & TICK_MASK) - TICK_HALF


def at_or_after(a, b):
    return ((a - b) & TICK_MASK) < TICK_HALF


def after(a, b):
    return np.logical_and(at_or_after(a, b), wrap(a) != wrap(b))


def before(a, b):
    return np.logical_not(at_or_after(a, b))


def grid_add(tick, step):
    """tick + step on the grid of ticks that are 9 modulo 10: a sum past 2^48 moves on by 6."""
    total = wrap(tick) + step
    return wrap(total) + (GRID_WRAP_STEP if total >= TICK_MODULUS else 0)


def grid_round(tick):
    """The first tick at or after this one that is 9 modulo 10, in tick order."""
    tick = wrap(tick)
    return grid_add(tick, (9 - tick % 10) % 10)


def order_key(origin):
    """Sort key of ticks in tick order from an origin."""
    return lambda tick: diff(tick, origin)

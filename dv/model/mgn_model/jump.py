"""Code jump of a tracking channel: one subcarrier half-period slewed at sample boundaries."""
from dataclasses import dataclass, field

import numpy as np

from .tickorder import at_or_after, diff

SLEW_MAX = 1 << 27
TOWARD_VE, TOWARD_VL = 0, 1
REFUSE_BUSY, REFUSE_BOTH_CODES, REFUSE_MEM_RANGE, REFUSE_MEM_OVL, REFUSE_BOC_RATE, REFUSE_JUMP = range(1, 7)


def half_period(boc_k):
    """J in 2^-32 chip steps: round(2^32 / BOC_K), or a whole chip step without a subcarrier."""
    if not boc_k:
        return 1 << 32
    return ((1 << 33) + boc_k) // (2 * boc_k)


@dataclass
class Jump:
    tick: int
    direction: int
    end_tick: int = None


@dataclass
class JumpState:
    """Jump requests of one run and the jump under way.

    A request is (tick, direction): the jump begins at the first sample taken at or
    after that tick, which the design shows in JUMP_TICK. A request whose first
    sample would fall inside a jump under way is refused.
    """

    half: int
    requests: list = field(default_factory=list)
    left: int = 0
    direction: int = TOWARD_VE
    begun: list = field(default_factory=list)
    refused: list = field(default_factory=list)

    def __post_init__(self):
        self.requests = sorted(self.requests)

    def plan(self, ticks, word, commit=False):
        """Signed slew per sample (added after the sample) and the mask of slewed samples."""
        count = len(ticks)
        extra = np.zeros(count, dtype=np.int64)
        slewed = np.zeros(count, dtype=bool)
        requests = list(self.requests)
        left, direction = self.left, self.direction
        # ticks as distances from the first sample, so the search holds across the 2^48 wrap
        origin = int(ticks[0]) if count else 0
        offsets = diff(np.asarray(ticks, dtype=np.int64), origin)
        begun, refused = [], []
        n = 0
        while n < count:
            if left == 0:
                if not requests:
                    break
                tick, wanted = requests[0]
                k = int(np.searchsorted(offsets, diff(tick, origin)))
                if k >= count:
                    break
                requests.pop(0)
                n = max(n, k)
                left, direction = self.half, wanted
                begun.append(Jump(tick=int(ticks[n]), direction=wanted))
            step = SLEW_MAX if direction == TOWARD_VE else min(SLEW_MAX, word & 0xFFFFFFFF)
            sign = 1 if direction == TOWARD_VE else -1
            if step == 0:
                # toward VL at a code rate of zero the jump never ends
                slewed[n:] = True
                n = count
                break
            whole = min(left // step, count - n)
            extra[n:n + whole] = sign * step
            slewed[n:n + whole] = True
            left -= whole * step
            n += whole
            if 0 < left < step and n < count:
                extra[n] = sign * left
                slewed[n] = True
                left = 0
                n += 1
            if left == 0:
                end = int(ticks[n - 1])
                if begun:
                    begun[-1].end_tick = end
                elif self.begun:
                    self.begun[-1].end_tick = end
                while requests and diff(requests[0][0], end) <= 0:
                    refused.append(requests.pop(0))
        if commit:
            self.requests, self.left, self.direction = requests, left, direction
            self.begun.extend(begun)
            self.refused.extend(refused)
        return extra, slewed

    def cancel_after(self, tick):
        """A stop at this tick: requests not begun by then are dropped, and a jump under way ends with the run."""
        self.requests = [r for r in self.requests if not at_or_after(r[0], tick)]

    def under_way(self):
        return self.left > 0

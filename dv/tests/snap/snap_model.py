"""Capture buffer model of doc/snap.rst, fed with the same sample bursts as the bench players.
Ticks are 48-bit and compared in tick order (doc/interface.rst, Tick order)."""
from mgn_model.tickorder import TICK_HALF, wrap

WORDS = 32768
SAMPLES = WORDS * 8
RATE_STEP = {0: 10, 1: 5, 2: 1, 3: 1}

ERR_LAPPED = 1
ERR_NO_DATA = 2
ERR_GAP = 3


def player_value(tick, stream_b, multiplier, shift):
    mixed = ((tick ^ (0x5555 if stream_b else 0)) * multiplier) & ((1 << 64) - 1)
    return (mixed >> shift) & 0xFF


def player_sample(tick, stream_b):
    """The bench players emit these 8-bit values for a tick."""
    return player_value(tick, stream_b, 2654435761, 13), player_value(tick, stream_b, 2246822519, 17)


def quantize(value, thresh):
    signed = value - 256 if value & 0x80 else value
    return (int(signed < 0) << 1) | int(abs(signed) >= thresh)


class SnapModel:
    def __init__(self):
        self.thresh = 0x10
        self.running = False
        self.need_start = False
        self.stream = 0
        self.mode = 0
        self.session = False
        self.full = False
        self.tag = 0
        self.t0 = 0
        self.step = 1
        self.rate = 0
        self.expect = 0
        self.count = 0
        self.codes = {}
        self.restarts = 0
        self.full_events = 0

    # control
    def arm(self, stream, mode):
        self.running = True
        self.need_start = True
        self.full = False
        self.stream = stream
        self.mode = mode

    def stop(self):
        self.running = False
        self._drop_partial()

    def _drop_partial(self):
        partial = self.count % 8
        for index in range(self.count - partial, self.count):
            self.codes.pop(wrap(self.t0 + index * self.step), None)
        self.count -= partial

    # intake
    def feed(self, stream, tick, gap, rate):
        if not self.running or stream != self.stream:
            return
        tick = wrap(tick)
        if self.need_start or gap or tick != self.expect:
            if not self.need_start:
                self.restarts += 1
            self._drop_partial()
            self.need_start = False
            self.session = True
            self.tag = (self.tag + 1) & 0xFFFF
            self.t0 = tick
            self.rate = rate
            self.step = RATE_STEP[rate]
            self.count = 0
            self.codes = {}
        value_i, value_q = player_sample(tick, stream == 1)
        self.codes[tick] = (quantize(value_i, self.thresh), quantize(value_q, self.thresh))
        self.count += 1
        self.expect = wrap(tick + self.step)
        if self.mode == 1 and self.count == SAMPLES:
            self.running = False
            self.full = True
            self.full_events += 1

    def feed_burst(self, stream, first_tick, count, step, gap, rate):
        for index in range(count):
            self.feed(stream, first_tick + index * step, gap and index == 0, rate)

    # what the store holds
    @property
    def written(self):
        return self.count // 8 * 8

    @property
    def last_tick(self):
        return wrap(self.t0 + (self.written - 1) * self.step)

    @property
    def oldest_tick(self):
        if self.written <= SAMPLES:
            return self.t0
        return wrap(self.last_tick - (SAMPLES - 1) * self.step)

    @property
    def wrap_tick(self):
        laps = (self.written - 1) // SAMPLES
        return wrap(self.t0 + laps * SAMPLES * self.step)

    def first_of_window(self, start_tick):
        """Tick of the first sample of a window, or None when the window reaches before the session:
        the offset from T0 plus R - 1, modulo 2^48, is before zero in tick order."""
        offset = wrap(start_tick - self.t0 + self.step - 1)
        if offset >= TICK_HALF:
            return None
        return wrap(self.t0 + offset // self.step * self.step)

    def window(self, start_tick, length):
        """Expected samples of a window, in order, from the ticks of the current session."""
        first = self.first_of_window(start_tick)
        return [wrap(first + index * self.step) for index in range(length)]

    def code_at(self, tick):
        return self.codes.get(tick)

"""Descriptor checks of the time plan, as seen at the ports."""

from dataclasses import dataclass, field

from . import capacity, code, modem, spec

# Ticks by which another carrier's stream time can lead the checked carrier's (one sample at k = 7)
STREAM_SKEW_TICKS = 128


class AmbiguousCase(Exception):
    """The outcome depends on when the instance checks the descriptor."""


@dataclass
class CarrierState:
    changes: list = field(default_factory=list)
    bursts: list = field(default_factory=list)

    def rate_at(self, tick):
        rate = 0
        for effective, new_rate in self.changes:
            if effective <= tick:
                rate = new_rate
        return rate


@dataclass
class BurstTimes:
    rate: int
    start: int
    end: int
    window_start: int
    sample_end: int
    total_symbols: int
    cost: int = 0


def burst_times(descriptor, rate, uw_length):
    total = modem.total_symbols(uw_length, descriptor.data_symbols, descriptor.pilot_pitch, descriptor.pilot_length)
    end = descriptor.start_time + (total - 1) * spec.symbol_ticks(rate)
    window_start = descriptor.start_time - spec.window_lead_samples() * spec.sample_ticks(rate)
    sample_end = end + spec.window_tail_samples() * spec.sample_ticks(rate)
    return BurstTimes(rate, descriptor.start_time, end, window_start, sample_end, total)


class TimePlan:
    """Reference of the descriptor checks in the order of the interface specification.

    Stream time at the check is known only within [earliest, latest]. A decision that differs
    between the two ends raises AmbiguousCase so that a case never depends on fetch timing.
    """

    def __init__(self, frame_reference, frame_period, setup_margin, uw_lengths):
        self.frame_reference = frame_reference
        self.frame_period = frame_period
        self.setup_margin = setup_margin
        self.uw_lengths = uw_lengths
        self.carriers = [CarrierState() for _ in range(spec.NUM_CARRIERS)]
        self.sequence = [0] * spec.NUM_CARRIERS
        self.latest = None

    def check(self, descriptor, earliest, latest):
        self.latest = latest
        outcomes = {self._check(descriptor, stream_time, commit=False) for stream_time in (earliest, latest)}
        if len(outcomes) != 1:
            raise AmbiguousCase(f"{descriptor} gives {outcomes}")
        return self._check(descriptor, latest, commit=True)

    def _check(self, descriptor, stream_time, commit):
        if descriptor.kind == spec.DESC_BURST:
            return self._check_burst(descriptor, stream_time, commit)
        if descriptor.kind == spec.DESC_RATE_CHANGE:
            return self._check_rate_change(descriptor, stream_time, commit)
        return "invalid", None

    def _burst_fields_valid(self, descriptor):
        uw_length = self.uw_lengths[descriptor.uw_index] if 0 <= descriptor.uw_index < spec.UW_ENTRIES else 0
        if descriptor.carrier >= spec.NUM_CARRIERS or descriptor.reserved:
            return False
        if descriptor.modulation not in spec.MODULATIONS.values() or descriptor.rate_index >= spec.APSK_TABLES:
            return False
        if uw_length == 0 or not 1 <= descriptor.pilot_length <= spec.PILOT_LENGTH_MAX:
            return False
        if not 1 <= descriptor.pilot_pitch <= min(spec.PILOT_PITCH_MAX, 2 * uw_length):
            return False
        if not 1 <= descriptor.data_symbols <= spec.MAX_DATA_SYMBOLS:
            return False
        if modem.pilot_blocks(descriptor.data_symbols, descriptor.pilot_pitch) > spec.PILOT_BLOCKS_MAX:
            return False
        if modem.total_symbols(uw_length, descriptor.data_symbols, descriptor.pilot_pitch, descriptor.pilot_length) < spec.MIN_BURST_SYMBOLS:
            return False
        bits = [2, 3, 4][descriptor.modulation]
        return code.code_params(descriptor.payload_bits, descriptor.data_symbols, bits).valid

    def _check_burst(self, descriptor, stream_time, commit):
        if not self._burst_fields_valid(descriptor):
            return "invalid", None
        carrier = self.carriers[descriptor.carrier]
        uw_length = self.uw_lengths[descriptor.uw_index]
        rate_at_start = carrier.rate_at(descriptor.start_time)
        if rate_at_start == 0:
            return "invalid", None
        times = burst_times(descriptor, rate_at_start, uw_length)
        rate = carrier.rate_at(times.window_start)
        if rate != rate_at_start:
            raise AmbiguousCase("burst window starts under another rate")
        if rate == 0 or (descriptor.start_time - self.frame_reference) % spec.sample_ticks(rate):
            return "invalid", None
        if descriptor.start_time > stream_time + spec.FAR_AHEAD_TICKS:
            return "invalid", None
        if times.window_start <= stream_time + self.setup_margin:
            return "late", None
        if carrier.bursts and descriptor.start_time <= carrier.bursts[-1].end:
            return "overlap", None
        if any(times.window_start < effective <= times.sample_end for effective, _ in carrier.changes):
            return "overlap", None
        bits = [2, 3, 4][descriptor.modulation]
        times.cost = capacity.burst_cost(code.code_params(descriptor.payload_bits, descriptor.data_symbols, bits))
        if self._over_capacity(times):
            return "over_capacity", None
        if commit:
            carrier.bursts.append(times)
            sequence = self.sequence[descriptor.carrier]
            self.sequence[descriptor.carrier] = (sequence + 1) & 0xFFFF
            return "accepted", (times, sequence)
        return "accepted", None

    def _over_capacity(self, times):
        """Decode capacity rule, decided only where the live bursts that matter are certain.

        A burst is certainly live while the stream has not reached its window start, because
        no unit can end it and write its report before its first sample. Any other earlier
        burst may or may not have released its context, so it counts only towards the upper
        load, as does an end that lies within a tick of the horizon.
        """
        certain = uncertain = 0
        for state in self.carriers:
            for other in state.bursts:
                distance = abs(other.end - times.end)
                if distance > capacity.HORIZON_TICKS + 1:
                    continue
                live = self.latest is not None and self.latest + STREAM_SKEW_TICKS < other.window_start
                if live and distance < capacity.HORIZON_TICKS - 1:
                    certain += other.cost
                else:
                    uncertain += other.cost
        if times.cost + certain > capacity.LOAD_LIMIT:
            return True
        if times.cost + certain + uncertain > capacity.LOAD_LIMIT:
            raise AmbiguousCase("the capacity rule depends on which bursts are still live")
        return False

    def _check_rate_change(self, descriptor, stream_time, commit):
        if descriptor.carrier >= spec.NUM_CARRIERS or descriptor.rate not in (0, 2, 3, 4, 5, 6, 7):
            return "invalid", None
        if descriptor.effective_time < self.frame_reference or (descriptor.effective_time - self.frame_reference) % self.frame_period:
            return "invalid", None
        if descriptor.effective_time <= stream_time + self.setup_margin:
            return "late", None
        carrier = self.carriers[descriptor.carrier]
        if any(burst.sample_end >= descriptor.effective_time for burst in carrier.bursts):
            return "overlap", None
        if commit:
            carrier.changes.append((descriptor.effective_time, descriptor.rate))
            carrier.changes.sort()
        return "rate_change", None

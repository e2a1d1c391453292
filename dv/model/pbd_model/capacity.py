"""Decode capacity rule of the time plan engine, as an upper bound for case definitions."""

import numpy as np
from py3gpp.nrLDPCEncode import _load_basegraph

from . import code, spec

HORIZON_TICKS = 18200
LOAD_LIMIT = 21200
HAZARD_CYCLES = 20
OVERHEAD_CYCLES = 200


def circulants(rows):
    """Non-zero circulants in the first rows of base graph 2."""
    graph = np.array(_load_basegraph(0, 2))
    return int((graph[:rows] >= 0).sum())


def burst_cost(params):
    """Worst-case decode cost in engine cycles of a burst with these code parameters."""
    return spec.MAX_ITERATIONS * (circulants(params.rows) + HAZARD_CYCLES) + OVERHEAD_CYCLES


def worst_load(case):
    """Largest load the rule can see for any accepted burst of a built case.

    The rule only counts bursts that still hold a context, which depends on when reports are
    written. Counting every earlier accepted burst gives a bound that holds whatever that timing.
    """
    ends = []
    worst = 0
    for report, entry in zip(case.expected_reports, case.descriptors):
        if entry["kind"] != "burst" or report["sequence"] < 0:
            continue
        descriptor = entry["descriptor"]
        bits = [2, 3, 4][descriptor.modulation]
        cost = burst_cost(code.code_params(descriptor.payload_bits, descriptor.data_symbols, bits))
        end = _end_time(case, descriptor)
        load = cost + sum(other_cost for other_end, other_cost in ends if abs(other_end - end) <= HORIZON_TICKS)
        worst = max(worst, load)
        ends.append((end, cost))
    return worst


def _end_time(case, descriptor):
    for burst in case.timeplan.carriers[descriptor.carrier].bursts:
        if burst.start == descriptor.start_time:
            return burst.end
    raise KeyError(descriptor)

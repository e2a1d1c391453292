import pytest

from pbd_model import plan, ring, spec

PERIOD = 16384
REFERENCE = 1 << 32
UW = [64, 32, 128, 96, 64, 48, 80, 112]


def timeplan():
    return plan.TimePlan(REFERENCE, PERIOD, 2048, UW)


def burst(carrier=0, start_sample=500, frame=1, rate=3, **fields):
    values = dict(
        carrier=carrier, tag=1, modulation=0, rate_index=0, uw_index=0, pilot_length=4, pilot_pitch=64,
        payload_bits=400, data_symbols=424, start_time=REFERENCE + frame * PERIOD + (start_sample << rate),
    )
    values.update(fields)
    return ring.BurstDescriptor(**values)


def enable(table, carrier=0, rate=3, frame=1):
    change = ring.RateChangeDescriptor(carrier, 0x8000, rate, REFERENCE + frame * PERIOD)
    assert table.check(change, REFERENCE, REFERENCE + 600)[0] == "rate_change"


def test_accepts_and_numbers_bursts():
    table = timeplan()
    enable(table)
    first = table.check(burst(), REFERENCE, REFERENCE + 600)
    second = table.check(burst(start_sample=1700), REFERENCE, REFERENCE + 600)
    assert first[0] == second[0] == "accepted"
    assert (first[1][1], second[1][1]) == (0, 1)


@pytest.mark.parametrize(
    "fields",
    [
        {"pilot_pitch": 129},
        {"uw_index": 1, "pilot_pitch": 65},
        {"payload_bits": 23},
        {"data_symbols": 235, "payload_bits": 400},
        {"pilot_length": 16},
        {"modulation": 3},
        {"reserved": 1},
        {"data_symbols": 20, "payload_bits": 24},
    ],
)
def test_invalid_fields(fields):
    table = timeplan()
    enable(table)
    assert table.check(burst(**fields), REFERENCE, REFERENCE + 600)[0] == "invalid"


def test_invalid_disabled_off_grid_and_far_ahead():
    table = timeplan()
    enable(table)
    assert table.check(burst(carrier=1), REFERENCE, REFERENCE + 600)[0] == "invalid"
    off_grid = burst()
    off_grid.start_time += 3
    assert table.check(off_grid, REFERENCE, REFERENCE + 600)[0] == "invalid"
    far = burst()
    far.start_time += spec.FAR_AHEAD_TICKS + PERIOD
    assert table.check(far, REFERENCE, REFERENCE + 600)[0] == "invalid"


def test_late_and_overlap():
    table = timeplan()
    enable(table)
    assert table.check(burst(), REFERENCE, REFERENCE + 600)[0] == "accepted"
    assert table.check(burst(start_sample=700), REFERENCE, REFERENCE + 600)[0] == "overlap"
    late = burst(start_sample=80)
    assert table.check(late, REFERENCE + PERIOD, REFERENCE + PERIOD + 100)[0] == "late"


def test_rate_change_conflicts():
    table = timeplan()
    enable(table)
    assert table.check(burst(start_sample=1800), REFERENCE, REFERENCE + 600)[0] == "accepted"
    change = ring.RateChangeDescriptor(0, 0x8001, 4, REFERENCE + 2 * PERIOD)
    assert table.check(change, REFERENCE, REFERENCE + 600)[0] == "overlap"
    later = ring.RateChangeDescriptor(0, 0x8002, 4, REFERENCE + 4 * PERIOD)
    assert table.check(later, REFERENCE, REFERENCE + 600)[0] == "rate_change"
    crossing = burst(start_sample=1900, frame=3)
    assert table.check(crossing, REFERENCE, REFERENCE + 600)[0] == "overlap"


def test_ambiguous_timing_is_refused():
    table = timeplan()
    enable(table)
    with pytest.raises(plan.AmbiguousCase):
        table.check(burst(start_sample=300), REFERENCE, REFERENCE + PERIOD)


@pytest.mark.parametrize("pitch", [1, 4, 64])
def test_pilot_block_limit(pitch):
    # Check both sides of 255 blocks, with the last period full and with one symbol in it
    cases = [
        (255 * pitch, "accepted"),
        (254 * pitch + 1, "accepted"),
        (255 * pitch + 1, "invalid"),
        (256 * pitch, "invalid"),
    ]
    for data_symbols, outcome in cases:
        table = timeplan()
        enable(table)
        result = table.check(burst(pilot_pitch=pitch, data_symbols=data_symbols), REFERENCE, REFERENCE + 600)
        assert result[0] == outcome, (pitch, data_symbols)

    # Accept the same data at the next pitch, so that only the block count was refused
    table = timeplan()
    enable(table)
    result = table.check(burst(pilot_pitch=pitch + 1, data_symbols=255 * pitch + 1), REFERENCE, REFERENCE + 600)
    assert result[0] == "accepted"


def eight_worst_ends(table):
    """Eight bursts of the largest cost on eight carriers at k = 3, ending in one symbol."""
    ends = []
    for carrier in range(spec.NUM_CARRIERS):
        enable(table, carrier=carrier)
        worst = burst(carrier=carrier, uw_index=2, pilot_pitch=256, payload_bits=1896, data_symbols=4800)
        outcome, (times, _) = table.check(worst, REFERENCE, REFERENCE + 600)
        assert outcome == "accepted" and times.cost == 2370
        ends.append(times.end)
    assert len(set(ends)) == 1
    return ends[0]


def short_burst_ending(end, carrier=0, payload_bits=24, data_symbols=181):
    """A burst of 257 symbols at k = 3 whose last symbol lies at the given tick."""
    start = end - (2 * 257 - 2) * 8
    return burst(carrier=carrier, start_sample=0, payload_bits=payload_bits, data_symbols=data_symbols, start_time=start)


def test_capacity_rejects_a_ninth_worst_case_end():
    table = timeplan()
    group_end = eight_worst_ends(table)

    # Reject 21,330 cycles, then accept 19,720 because the rejected burst is not counted
    ninth = short_burst_ending(group_end + 4736)
    assert table.check(ninth, REFERENCE, REFERENCE + 600)[0] == "over_capacity"
    cheap = short_burst_ending(group_end + 4736, carrier=1, payload_bits=400, data_symbols=250)
    outcome, (times, sequence) = table.check(cheap, REFERENCE, REFERENCE + 600)
    assert outcome == "accepted" and times.cost == 760 and sequence == 1

    # Count an end on either side up to the horizon, and none beyond it
    table = timeplan()
    group_end = eight_worst_ends(table)
    assert table.check(short_burst_ending(group_end + 18200 - 8, carrier=2), REFERENCE, REFERENCE + 600)[0] == "over_capacity"
    assert table.check(short_burst_ending(group_end + 18200 + 8, carrier=3), REFERENCE, REFERENCE + 600)[0] == "accepted"


def test_capacity_rejection_comes_after_overlap():
    table = timeplan()
    group_end = eight_worst_ends(table)
    inside = short_burst_ending(group_end + 2000)
    assert table.check(inside, REFERENCE, REFERENCE + 600)[0] == "overlap"


def test_capacity_refuses_unknown_liveness():
    # Once the stream may have reached the group's windows, their contexts may be free
    table = timeplan()
    group_end = eight_worst_ends(table)
    ninth = short_burst_ending(group_end + 4736)
    with pytest.raises(plan.AmbiguousCase):
        table.check(ninth, REFERENCE, REFERENCE + 2 * PERIOD)

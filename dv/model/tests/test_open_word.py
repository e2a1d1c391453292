import json
import math
import os
from fractions import Fraction

from pbd_model import case, code, pool, spec

CASES = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases")


def built(name):
    with open(os.path.join(CASES, name + ".json")) as handle:
        result = case.Case(json.load(handle))
    result.build_plan()
    return result


def bursts(result):
    return [entry for entry in result.descriptors if "times" in entry]


def needed_sample(entry):
    """Burst sample index of the last sample that the datapath reads for the burst.

    The two idle-latency runs of the specification that differ by one sample of timing place
    it at the sample below the last symbol's position plus SAMPLES_AFTER_LAST_SYMBOL.
    """
    times = entry["times"]
    position = spec.window_lead_samples() + 2 * (times.total_symbols - 1) + entry.get("timing", 0.0)
    return math.floor(position) + pool.SAMPLES_AFTER_LAST_SYMBOL


def exact_needed_sample(entry):
    """Burst sample index of the last sample that a burst read in its first chunk without a
    timing step waits for, 10 samples past the integer part of its last symbol's position."""
    return needed_sample(entry) - 1


def sample_tick(entry, index):
    return entry["times"].window_start + index * spec.sample_ticks(entry["times"].rate)


def window_ticks(entry):
    return sample_tick(entry, 0), sample_tick(entry, pool.sample_count(entry["times"]) - 1)


def opens_word(entry):
    return needed_sample(entry) % pool.WORD_SAMPLES == 0


def test_needed_sample_matches_the_measured_idle_runs():
    best = bursts(built("idle_latency_limit"))[0]
    worst = bursts(built("idle_latency_limit_word_edge"))[0]
    assert needed_sample(best) % pool.WORD_SAMPLES == pool.WORD_SAMPLES - 1
    assert opens_word(worst)


def test_idle_latency_worst_is_the_slowest_longest_period_full_decode():
    entry = bursts(built("idle_latency_worst"))[0]
    descriptor = entry["descriptor"]
    assert entry["times"].rate == spec.RATE_K_MAX
    assert descriptor.pilot_pitch == spec.PILOT_PITCH_MAX
    assert descriptor.pilot_length == spec.PILOT_LENGTH_MAX
    assert descriptor.data_symbols % spec.PILOT_PITCH_MAX == 0
    params = code.code_params(descriptor.payload_bits, descriptor.data_symbols, 2)
    assert params.zc == spec.ZC_MAX and params.rows == 42
    assert entry.get("expect", "crc_pass") == "crc_pass" and entry.get("codeword", True)
    assert entry["iterations"] == spec.MAX_ITERATIONS
    assert opens_word(entry)


def test_pool_wrap_open_word_takes_the_last_fresh_page():
    result = built("pool_wrap_open_word")
    entries = bursts(result)
    slow = next(entry for entry in entries if entry["times"].rate == spec.RATE_K_MAX)
    requests = sorted((tick, entry["tag"], page) for entry in entries for page, tick in enumerate(pool.page_ticks(entry["times"])))
    order = [(tag, page) for _, tag, page in requests]

    # The slow burst's first page is the last never-used page, and its second a returned one.
    # Keep other requests clear of the whole first word, so that a pool that takes the page at
    # the word's first sample hands out the same page.
    first = order.index((slow["tag"], 0))
    assert first == pool.POOL_PAGES - 1
    tick = requests[first][0]
    quiet = (sample_tick(slow, 0) - 1024, tick + 1024)
    assert all(not quiet[0] <= other <= quiet[1] for other, tag, _ in requests if tag != slow["tag"])
    assert len(requests) > pool.POOL_PAGES

    # The last needed sample opens a word on the page taken after the wrap
    assert opens_word(slow)
    assert needed_sample(slow) // pool.PAGE_SAMPLES == 1


def test_full_rate_open_word_reads_the_open_word_with_every_window_pair_open():
    result = built("full_rate_open_word")
    assert sum(Fraction(1, 1 << rates[-1][1]) for rates in result.rate_plan.values()) == 1
    assert len(result.rate_plan) == spec.NUM_CARRIERS
    entries = bursts(result)
    slow = min(entries, key=lambda entry: (-entry["times"].rate, entry["tag"]))
    assert opens_word(slow)

    # Two windows of every carrier are open from the first to the last sample of the open word
    first = sample_tick(slow, needed_sample(slow))
    last = sample_tick(slow, needed_sample(slow) + pool.WORD_SAMPLES - 1)
    for carrier in range(spec.NUM_CARRIERS):
        open_windows = [entry for entry in entries if entry["carrier"] == carrier
                        and window_ticks(entry)[0] <= first and window_ticks(entry)[1] >= last]
        assert len(open_windows) == 2, carrier


def test_overrun_open_word_fails_at_the_page_of_its_open_word():
    result = built("overrun_open_word")
    entries = bursts(result)
    ordered = sorted(entries, key=lambda entry: pool.notice_tick(entry["times"], result.uw_lengths[entry["descriptor"].uw_index]))
    slow = [entry for entry in ordered if entry["carrier"] == 7]
    single, follower = slow
    assert single["expect"] == "overrun" and follower.get("expect", "crc_pass") == "crc_pass"
    needed = exact_needed_sample(single)
    assert needed % pool.WORD_SAMPLES == 0 and needed % pool.PAGE_SAMPLES == 0

    # Give out pages to the bursts that wait for an LLR buffer, as in pool_exhausted_trailing
    early = [entry for entry in ordered if entry["carrier"] != 7][: spec.PAYLOAD_BUFFERS + 16 - 1]
    holders = [entry for entry in ordered if entry["carrier"] != 7 and entry not in early]
    taken_up = pool.last_word_tick(single["times"], single["timing"])
    items = [pool.PageHolder(single["tag"], single["times"], result.uw_lengths[single["descriptor"].uw_index], taken_up_tick=taken_up)]
    items += [pool.PageHolder(entry["tag"], entry["times"], result.uw_lengths[entry["descriptor"].uw_index]) for entry in holders]
    log = pool.fill(items)
    full = next(tick for tick, _, _, free in log if free == 0)

    # The request for the page of the open word finds the pool empty, before any holder fails
    page = needed // pool.PAGE_SAMPLES
    assert items[0].failed == "overrun" and items[0].pages == page
    assert items[0].failed_tick == pool.page_ticks(single["times"])[page]
    assert full + 256 <= sample_tick(single, needed)
    for item, entry in zip(items[1:], holders):
        assert (item.failed or "crc_pass") == entry.get("expect", "crc_pass"), hex(item.name)
        assert item.failed_tick == 0 or item.failed_tick >= items[0].failed_tick + 256

    # The follower opens its window after every holder has ended
    assert follower["times"].window_start > max(item.failed_tick for item in items) + 4096


def test_rate_change_open_word_ends_one_sample_before_the_change():
    result = built("rate_change_open_word")
    entries = bursts(result)
    changes = [entry for entry in result.descriptors if entry["kind"] == "rate_change" and entry["frame"] > 1]
    assert len(changes) == 1
    change = changes[0]
    boundary = result.frame_start(change["frame"])
    before = [entry for entry in entries if entry["carrier"] == change["carrier"] and entry["times"].window_start < boundary]
    assert len(before) == 1
    entry = before[0]
    assert window_ticks(entry)[1] == boundary - spec.sample_ticks(entry["times"].rate)
    assert opens_word(entry)
    after = [item for item in entries if item["carrier"] == change["carrier"] and item["times"].window_start >= boundary]
    assert after and all(item["times"].rate == change["rate"] for item in after)

    # Bursts of the other carriers cross the boundary
    assert any(window_ticks(item)[0] < boundary < window_ticks(item)[1] for item in entries if item["carrier"] != change["carrier"])

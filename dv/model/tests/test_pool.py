import json
import os

from pbd_model import case, pool, spec

CASES = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases")
LLR_BUFFERS = 16
IDLE_LATENCY = 4800


def built(name):
    with open(os.path.join(CASES, name + ".json")) as handle:
        result = case.Case(json.load(handle))
    result.build_plan()
    return result


def bursts_by_notice(result):
    entries = [entry for entry in result.descriptors if "times" in entry]
    return sorted(entries, key=lambda entry: pool.notice_tick(entry["times"], result.uw_lengths[entry["descriptor"].uw_index]))


def test_page_ticks_follow_the_window():
    times = case.plan.BurstTimes(rate=3, start=10000, end=10000 + 2 * 329 * 8, window_start=10000 - 76 * 8, sample_end=0, total_symbols=330)
    ticks = pool.page_ticks(times)
    assert pool.sample_count(times) == 811
    assert len(ticks) == 4
    assert ticks[0] == times.window_start + 3 * 8 and ticks[3] == times.window_start + 771 * 8


def test_fill_reports_each_shortage():
    def holder(name, start, total, rate=3):
        window_start = start - 76 * (1 << rate)
        times = case.plan.BurstTimes(rate, start, 0, window_start, 0, total)
        return pool.PageHolder(name, times, 128)

    # Two bursts of 16 pages leave two pages, so a third ends after its notice with two
    holders = [holder("a", 1000, 1955), holder("b", 1008, 1955), holder("c", 60000, 1955), holder("d", 80000, 200)]
    pool.fill(holders, free=34)
    assert [item.pages for item in holders] == [16, 16, 2, 0]
    assert [item.failed for item in holders] == ["", "", "overrun", "over_capacity"]

    # A shortage before the notice frees the burst's pages at once
    holders = [holder("a", 1000, 1955), holder("b", 30000, 400)]
    pool.fill(holders, free=17)
    assert holders[1].failed == "overrun" and holders[1].pages == 0


def test_pool_exhausted_runs_the_pool_out():
    result = built("pool_exhausted")
    ordered = [entry for entry in bursts_by_notice(result) if entry["frame"] == 1]
    early = ordered[: spec.PAYLOAD_BUFFERS + LLR_BUFFERS]
    holders = ordered[len(early):]

    # Fill every payload buffer and hold every LLR buffer before a holder is estimated
    first_notice = min(pool.notice_tick(entry["times"], result.uw_lengths[entry["descriptor"].uw_index]) for entry in holders)
    for entry in early:
        assert entry.get("expect", "crc_pass") == "crc_pass"
        assert entry["times"].sample_end + IDLE_LATENCY < first_notice

    # Give out the pages and compare each holder's end with the case's expectation
    items = [pool.PageHolder(entry["tag"], entry["times"], result.uw_lengths[entry["descriptor"].uw_index]) for entry in holders]
    log = pool.fill(items)
    assert min(free for _, _, _, free in log) == 0
    for item, entry in zip(items, holders):
        assert (item.failed or "crc_pass") == entry.get("expect", "crc_pass"), hex(item.name)
        assert item.pages <= pool.TABLE_PAGES
    assert {item.failed for item in items} == {"", "overrun", "over_capacity"}

    # Keep the requests that fill the pool and the first two shortages apart from any other
    full = next(tick for tick, _, _, free in log if free == 0)
    shortages = sorted({item.failed_tick for item in items if item.failed})[:2]
    ticks = sorted({tick for tick, _, _, _ in log})
    for turn in [full] + shortages:
        assert all(tick == turn or abs(tick - turn) >= 256 for tick in ticks), turn


def test_pool_exhausted_trailing_meets_the_empty_pool_after_take_up():
    result = built("pool_exhausted_trailing")
    ordered = [entry for entry in bursts_by_notice(result)]
    single = next(entry for entry in ordered if entry["descriptor"].carrier == 7)
    early = [entry for entry in ordered if entry is not single][: spec.PAYLOAD_BUFFERS + LLR_BUFFERS - 1]
    holders = [entry for entry in ordered if entry is not single and entry not in early]

    # Hold every LLR buffer but one with waiting jobs, and give that one to the single-period burst
    single_notice = pool.notice_tick(single["times"], result.uw_lengths[single["descriptor"].uw_index])
    assert single["descriptor"].pilot_pitch >= single["descriptor"].data_symbols
    for entry in early:
        assert entry["times"].sample_end + IDLE_LATENCY < single_notice
    for entry in holders:
        assert pool.notice_tick(entry["times"], result.uw_lengths[entry["descriptor"].uw_index]) > single_notice + IDLE_LATENCY // 2

    # Fill the pool before the single burst's last word and fail its trailing page after it
    taken_up = pool.last_word_tick(single["times"], single["timing"])
    items = [pool.PageHolder(single["tag"], single["times"], result.uw_lengths[single["descriptor"].uw_index], taken_up_tick=taken_up)]
    items += [pool.PageHolder(entry["tag"], entry["times"], result.uw_lengths[entry["descriptor"].uw_index]) for entry in holders]
    log = pool.fill(items)
    full = next(tick for tick, _, _, free in log if free == 0)
    assert items[0].failed == "moot" and items[0].pages == 3
    assert full + 256 <= taken_up <= items[0].failed_tick - 256
    for item, entry in zip(items[1:], holders):
        assert (item.failed or "crc_pass") == entry.get("expect", "crc_pass"), hex(item.name)
        assert item.failed_tick == 0 or item.failed_tick >= items[0].failed_tick + 256

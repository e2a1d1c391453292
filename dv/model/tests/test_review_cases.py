import json
import os

import numpy as np
import pytest

from pbd_model import capacity, case, probe, receiver, regmap, spec

CASES = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases")
HEADER = os.path.join(os.path.dirname(__file__), "..", "..", "..", "sw", "pbd_regs.h")
REVIEW_CASES = [
    "limit_burst_short_followers",
    "long_short_third_pages",
    "minimum_bursts_all_carriers",
    "full_rate_overlap_ready",
    "eight_ends_two_more",
    "long_short_third_pages_half_rate",
    "eight_ends_two_more_half_rate",
]


def built(name):
    with open(os.path.join(CASES, name + ".json")) as handle:
        result = case.Case(json.load(handle))
    result.build_plan()
    return result


def decoded(result, stream, burst):
    payload, ok = receiver.decode_transmission(result, stream, burst)
    return ok and np.array_equal(payload, burst["payload"])


@pytest.mark.parametrize("name", REVIEW_CASES)
def test_review_plans_pass_the_capacity_rule(name):
    result = built(name)
    assert capacity.worst_load(result) <= capacity.LOAD_LIMIT
    accepted = [report for report in result.expected_reports if report["sequence"] >= 0]
    assert accepted and all(report["statuses"] == [spec.STATUS["crc_pass"]] or report["statuses"] == [spec.STATUS["crc_fail"]]
                            for report in accepted)


def test_forced_limit_bursts_fail_and_short_bursts_decode():
    result = built("limit_burst_short_followers")
    stream = result.build_stream()
    forced = {burst["tag"] for burst in result.definition["bursts"] if not burst.get("codeword", True)}
    assert len(forced) == 5
    for burst in result.transmissions:
        assert decoded(result, stream, burst) == (burst["descriptor"].tag not in forced), burst["descriptor"].tag
    iterations = {report["tag"]: report["iterations"] for report in result.expected_reports if report["measured"]}
    assert all(iterations[tag] == spec.MAX_ITERATIONS for tag in forced)


def test_forced_limit_bursts_end_before_the_short_ones():
    result = built("limit_burst_short_followers")
    ends = {entry["descriptor"].tag: entry["times"].end for entry in result.descriptors if "times" in entry}
    forced = sorted(ends[burst["tag"]] for burst in result.definition["bursts"] if not burst.get("codeword", True))
    short = sorted(ends[burst["tag"]] for burst in result.definition["bursts"] if burst.get("codeword", True))
    long_burst = ends[7168]

    # The long burst ends last of the forced ones, so both engines are busy before it is due
    assert forced[-1] == long_burst
    assert short[0] > long_burst and len(short) == 4


def test_probe_file_watches_every_window(tmp_path):
    result = built("minimum_bursts_all_carriers")
    text = probe.lines(result, regmap.RegisterMap(HEADER))
    windows = [line.split() for line in text.splitlines() if line.startswith("window")]
    assert len(windows) == 24
    ticks = sorted(int(tick, 16) for _, _, tick in windows)
    assert all(later - earlier == 256 for earlier, later in zip(ticks, ticks[1:]))
    stream = result.build_stream()
    keys = set(zip(stream["carrier"].tolist(), stream["tick"].tolist()))
    assert all((int(carrier), int(tick, 16)) in keys for _, carrier, tick in windows)

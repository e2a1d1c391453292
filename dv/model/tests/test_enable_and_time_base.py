import copy
import json
import os

import numpy as np
import pytest

from pbd_model import case, probe, receiver, regmap, spec

CASES = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases")
HEADER = os.path.join(os.path.dirname(__file__), "..", "..", "..", "sw", "pbd_regs.h")


def definition(name):
    with open(os.path.join(CASES, name + ".json")) as handle:
        return json.load(handle)


def built(source):
    result = case.Case(source)
    result.build_plan()
    return result


def probe_lines(result):
    return probe.lines(result, regmap.RegisterMap(HEADER)).splitlines()


def test_disable_before_window_reports_overrun_without_samples():
    result = built(definition("disable_before_window"))
    report = result.expected_reports[-1]
    assert report["statuses"] == [spec.STATUS["overrun"]] and report["zeroed"] and not report["measured"]
    assert not result.expected_payloads
    window_start = result.descriptors[-1]["times"].window_start
    assert result.hold_tick < result.disable_tick < window_start
    stream = result.build_stream()
    assert stream["tick"][-1] < result.hold_tick


def test_disable_mid_window_holds_the_stream_at_half_the_window():
    result = built(definition("disable_mid_window"))
    times = result.descriptors[-1]["times"]
    assert abs((result.hold_tick - times.window_start) - (times.sample_end - times.window_start) / 2) <= 4
    assert result.disable_tick - result.hold_tick == result.settings["channel_delay"] + case.HOLD_LEAD_TICKS
    assert result.expected_reports[-1]["statuses"] == [spec.STATUS["overrun"]]
    stream = result.build_stream()
    assert stream["tick"][-1] < result.hold_tick <= stream["tick"][-1] + spec.sample_ticks(times.rate)


def test_disable_watches_idle_pages_and_reports_after_the_clear():
    result = built(definition("disable_before_window"))
    expects = [line.split() for line in probe_lines(result) if line.startswith("expect")]
    names = {fields[-1]: fields for fields in expects}
    assert set(names) == {"idle_after_disable", "pages_after_disable", "reports_after_disable"}
    low = int(names["idle_after_disable"][4], 16)
    assert low == result.disable_tick + spec.LATENCY_IDLE
    assert int(names["reports_after_disable"][3], 16) == len(result.expected_reports)


def test_burst_complete_before_the_clear_keeps_its_outcome():
    source = definition("disable_mid_window")
    source["settings"]["disable"] = {"tag": source["bursts"][0]["tag"], "window_fraction": 1.5}
    with pytest.raises(case.CaseError, match="against its expect"):
        built(source)
    source["bursts"][0].pop("expect")
    result = built(source)
    assert result.expected_reports[-1]["statuses"] == [spec.STATUS["crc_pass"]]
    assert len(result.expected_payloads) == 1


def test_clear_after_the_last_period_is_stored_is_refused():
    source = definition("disable_mid_window")
    source["settings"]["disable"]["window_fraction"] = 0.97
    with pytest.raises(case.CaseError, match="last period stored"):
        built(source)


def test_descriptor_decided_after_the_clear_is_refused():
    source = definition("disable_before_window")
    source["settings"]["disable"]["after_post"] = 100
    with pytest.raises(case.CaseError, match="decided after"):
        built(source)


def test_late_stream_start_marks_frames_from_the_reference():
    result = built(definition("stream_after_reference"))
    stream = result.build_stream()
    first = result.settings["stream_start_frame"]
    assert stream["tick"][0] == result.frame_start(first)
    markers = stream["tuser"] & 1 == 1
    assert int(stream["tuser"][0]) >> 1 == first
    assert np.all((stream["tick"][markers] - result.frame_reference) % result.frame_period == 0)
    burst = result.transmissions[0]
    payload, ok = receiver.decode_transmission(result, stream, burst)
    assert ok and np.array_equal(payload, burst["payload"])
    assert result.dropped_samples(stream) == result.frame_period >> 2


def test_extra_pulse_is_one_mismatch_and_missing_pulse_none():
    extra = built(definition("frame_pulse_extra"))
    until = extra.frame_start(7)
    assert extra.frame_mismatches(until) == [extra.frame_start(2) + extra.frame_period // 2]
    missing = built(definition("frame_pulse_missing"))
    assert missing.frame_mismatches(until) == []
    assert missing.frame_start(2) not in missing.pulse_ticks(until)
    line = [item for item in probe_lines(extra) if item.startswith("mismatch")][0].split()
    assert int(line[5]) == 1 and int(line[6], 16) == extra.frame_start(2) + extra.frame_period // 2


def test_reference_pulse_cannot_be_left_out():
    source = copy.deepcopy(definition("frame_pulse_missing"))
    source["settings"]["missing_pulse"] = 0
    with pytest.raises(case.CaseError, match="reference pulse"):
        built(source)


def test_never_enabled_drops_every_sample():
    result = built(definition("idle_while_streaming"))
    stream = result.build_stream()
    program = result.register_program(regmap.RegisterMap(HEADER)).text()
    control = regmap.RegisterMap(HEADER).address("CONTROL")
    assert all(line.split()[2] == "0" for line in program.splitlines() if line.startswith(f"W {control:x} "))
    assert result.dropped_samples(stream) == len(stream["tick"]) == 4 * 2 * (result.frame_period >> 2)

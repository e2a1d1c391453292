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


def test_stream_before_plan_sends_the_disabled_frames_at_the_first_rate():
    result = built(definition("time_base_stop_two_frames"))
    stream = result.build_stream()
    first_frame, rate = result.rate_plan[0][0]
    assert stream["tick"][0] == result.frame_reference and int(stream["tuser"][0]) == 1
    assert np.all(np.diff(stream["tick"]) == spec.sample_ticks(rate))
    assert result.dropped_samples(stream) == first_frame * (result.frame_period >> rate)
    plain = copy.deepcopy(definition("time_base_stop_two_frames"))
    plain["settings"]["stream_before_plan"] = False
    assert built(plain).build_stream()["tick"][0] == result.frame_start(first_frame)


def test_rate_change_after_a_long_stop_leaves_the_margin_of_its_case():
    result = built(definition("time_base_stop_two_frames"))
    change = next(entry for entry in result.descriptors if entry["kind"] == "rate_change")
    burst = next(entry for entry in result.descriptors if entry["kind"] == "burst")
    assert result.expected_reports[0]["statuses"] == [spec.STATUS["rate_change"]]
    assert result.expected_reports[1]["statuses"] == [spec.STATUS["crc_pass"]]
    margin = result.settings["setup_margin"]

    # Stream time at the check lies between the post, less the channel delay, and the allowance
    latest = change["post_tick"] + result.settings["check_allowance"]
    effective = result.frame_start(change["frame"])
    assert effective - (change["post_tick"] - result.settings["channel_delay"]) > margin + 3000
    assert effective > latest + margin
    assert burst["post_tick"] > change["post_tick"]

    # A stream time two frames ahead would make the same change late
    assert effective <= change["post_tick"] + 2 * result.frame_period + margin


def test_reference_check_reads_the_reference_pulse():
    from pbd_model import debug
    registers = regmap.RegisterMap(HEADER)
    result = debug.DebugCase(definition("time_base_stop_two_frames"))
    result.build_plan()
    lines = [line for line in result.program_lines(registers) if line.startswith("R ")]
    reference = result.frame_reference
    assert f"R {registers.address('FRAME_REFERENCE_LO'):x} {reference & 0xFFFFFFFF:x} ffffffff" in lines
    assert f"R {registers.address('FRAME_REFERENCE_HI'):x} {reference >> 32:x} ffffffff" in lines

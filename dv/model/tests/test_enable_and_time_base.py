import copy
import json
import os

import numpy as np
import pytest

from pbd_model import case, debug, plan, probe, receiver, reenable, regmap, spec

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


def written(source, name, folder):
    """Build a case of two parts into folder and return the register map it used."""
    registers = regmap.RegisterMap(HEADER)
    source["name"] = name
    reenable.build(source, str(folder), registers)
    return registers


def config_of(folder):
    with open(folder / "config.txt") as handle:
        return dict(line.split() for line in handle)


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


def kept_from(source):
    """Both parts of a kept-stream case with the stream they share."""
    source = reenable.place_pending_changes(source)
    source["settings"]["reenable"] = 1
    first = debug.new_case(source)
    first.build_plan()
    second, stream, _ = reenable.kept_parts(source, first)
    return first, second, stream


def kept(name):
    return kept_from(debug.with_base(definition(name), CASES))


def test_kept_stream_numbers_frames_on_through_the_new_reference():
    first, second, stream = kept("time_base_keep_enable_clear")
    period = first.frame_period
    assert (second.frame_reference - first.frame_reference) % period == 0
    assert second.frame_reference > first.part_end() + period

    # One sample a tick, and every marker numbered by its frame from the first reference
    ticks = np.unique(stream["tick"])
    assert np.array_equal(ticks, np.arange(stream["tick"][0], stream["tick"][-1] + 1, 4))
    assert len(stream["tick"]) == 4 * len(ticks)
    markers = (stream["tuser"] & 1) == 1
    frames = (stream["tick"][markers] - first.frame_reference) // period
    assert np.array_equal(stream["tuser"][markers] >> 1, frames & 0xFFFF)
    assert stream["tick"][-1] >= second.stream_end() - 4

    # The second part's burst rides on the same stream and decodes from it
    burst = second.transmissions[0]
    payload, ok = receiver.decode_transmission(second, stream, burst)
    assert ok and np.array_equal(payload, burst["payload"])


def test_kept_stream_lags_by_the_stop_and_keeps_the_rate_change_in_time():
    first, second, _ = kept("time_base_keep_enable_clear")
    period = first.frame_period
    hold = 2 * period + 500
    least, most = first.held_cycles()
    assert least == debug.QUIET_CYCLES + hold
    assert most == 2000 + debug.WAIT_POLL_CYCLES + hold + debug.STEP_ACCESS_CYCLES
    delay = first.settings["channel_delay"]
    low, high = second.settings["stream_lag"]
    assert (low, high) == (delay + least, delay + spec.NUM_CARRIERS + most)
    statuses = [report["statuses"] for report in second.expected_reports]
    assert statuses == [[spec.STATUS["rate_change"]], [spec.STATUS["crc_pass"]]]

    # At the least lag the port takes the marker of two frames before the reference by the post,
    # and the next one only after the check, so the change comes two frames after the newest
    change = second.entry_of(33537)
    allowance = second.settings["check_allowance"]
    newest = second.frame_reference - 2 * period
    assert second.frame_reference < newest + low <= change["post_tick"]
    assert newest + period + low > change["post_tick"] + allowance
    assert second.frame_start(change["frame"]) - newest > second.settings["setup_margin"] + 3000

    # A first marker placed by its own cycle would start the stream time at the reference, where
    # the same change is late
    margin = second.settings["setup_margin"]
    again = plan.TimePlan(second.frame_reference, period, margin, second.uw_lengths)
    reference = second.frame_reference
    assert again.check(change["descriptor"], reference, reference + allowance)[0] == "late"


def test_unstopped_twin_plays_the_same_sequence_without_a_queue():
    first, second, _ = kept("time_base_keep_enable_clear_unstopped")
    _, stopped, _ = kept("time_base_keep_enable_clear")
    assert first.held_cycles() == (0, 0)
    delay = first.settings["channel_delay"]
    assert second.settings["stream_lag"] == [delay, delay + spec.NUM_CARRIERS]

    # Both changes come two frames after the newest marker at the post
    change = second.entry_of(33537)
    assert second.frame_start(change["frame"]) == second.frame_reference + 2 * second.frame_period
    assert stopped.frame_start(stopped.entry_of(33537)["frame"]) == stopped.frame_reference
    statuses = [report["statuses"] for report in second.expected_reports]
    assert statuses == [report["statuses"] for report in stopped.expected_reports]
    assert second.expected_payloads[0]["data"] == stopped.expected_payloads[0]["data"]


def test_kept_stream_writes_the_checks_that_run_on_and_take_over(tmp_path):
    registers = written(definition("time_base_keep_enable_clear_unstopped"), "kept", tmp_path)
    first_config = config_of(tmp_path)
    second_config = config_of(tmp_path / "after_enable")
    assert (tmp_path / "samples.txt").exists() and not (tmp_path / "after_enable" / "samples.txt").exists()
    assert first_config["stream_runs_on"] == "1" and second_config["stream_carried"] == "1"

    # The first part counts the frame before the carriers' change, and does not wait for idle
    final = open(tmp_path / "final.txt").read().splitlines()
    dropped = registers.address("SAMPLES_DROPPED")
    assert f"R {dropped:x} {4 * (8192 >> 2):x} ffffffff" in final
    status = [line.split() for line in final if line.startswith(f"R {registers.address('STATUS'):x} ")][0]
    assert int(status[3], 16) & registers.field("STATUS", "IDLE") == 0

    # The second part leaves the count to the testbench, with the samples its change enables
    assert not any(line.startswith(f"R {dropped:x} ") for line in open(tmp_path / "after_enable" / "final.txt"))
    assert int(second_config["dropped_base"], 16) == 8192
    _, second, stream = kept("time_base_keep_enable_clear_unstopped")
    enabled = (stream["carrier"] == 0) & (stream["tick"] >= second.frame_start(2))
    assert int(second_config["enabled_samples"], 16) == np.count_nonzero(enabled)
    lead = [line for line in open(tmp_path / "after_enable" / "debug.txt") if line.startswith("L ")]
    assert lead == [f"L {second.frame_start(2):x} {second.settings['setup_margin'] + 3000:x}\n"]


def test_kept_stream_refuses_what_it_cannot_follow():
    source = debug.with_base(definition("time_base_keep_enable_clear"), CASES)
    unbounded = copy.deepcopy(source)
    unbounded["debug"].insert(3, {"op": "check_state"})
    with pytest.raises(case.CaseError, match="no bound"):
        kept_from(unbounded)
    early = copy.deepcopy(source)
    early["debug"][0].update({"frame": 0, "offset": 0})
    with pytest.raises(case.CaseError, match="after the first marker"):
        kept_from(early)
    slow = copy.deepcopy(source)
    slow["carriers"].pop("3")
    with pytest.raises(case.CaseError, match="one sample a tick"):
        kept_from(slow)


def restarted(name):
    """Both parts of a restarted case with the old stream up to the restart and the new one."""
    source = reenable.place_pending_changes(debug.with_base(definition(name), CASES))
    source["settings"]["reenable"] = 1
    first = debug.new_case(source)
    first.build_plan()
    second, old, new, _ = reenable.restarted_parts(source, first)
    return first, second, old, new


def test_stop_over_clear_lags_by_the_stop_up_to_the_clear():
    first, second, stream = kept("time_base_keep_stop_over_clear")
    _, stopped, _ = kept("time_base_keep_enable_clear")
    assert first.held_cycles() == (0, 0)
    hold = 2 * first.frame_period + 500
    delay = first.settings["channel_delay"]
    least = debug.QUIET_CYCLES + hold
    most = 2000 + debug.WAIT_POLL_CYCLES + hold + debug.STEP_ACCESS_CYCLES
    assert second.settings["stream_lag"] == [delay + least, delay + spec.NUM_CARRIERS + most]
    assert second.settings["stream_lag"] == stopped.settings["stream_lag"]

    # The change at the reference is in time only for a stream that lags by the queue
    change = second.entry_of(33537)
    assert second.frame_start(change["frame"]) == second.frame_reference
    statuses = [report["statuses"] for report in second.expected_reports]
    assert statuses == [[spec.STATUS["rate_change"]], [spec.STATUS["crc_pass"]]]
    reference = second.frame_reference
    again = plan.TimePlan(reference, second.frame_period, second.settings["setup_margin"], second.uw_lengths)
    allowance = second.settings["check_allowance"]
    assert again.check(change["descriptor"], reference, reference + allowance)[0] == "late"
    payload, ok = receiver.decode_transmission(second, stream, second.transmissions[0])
    assert ok and np.array_equal(payload, second.transmissions[0]["payload"])


def test_stop_over_clear_writes_the_hold_and_limit(tmp_path):
    source = debug.with_base(definition("time_base_keep_stop_over_clear"), CASES)
    written(source, "stop_over_clear", tmp_path)
    config = config_of(tmp_path)
    assert config["stop_over_disable"] == "1"
    assert int(config["stop_hold"], 16) == 2 * 8192 + 500 and int(config["stop_limit"], 16) == 2000
    plain = case.Case(definition("enable_toggle") | {"settings": {"stop_over_disable": True}})
    assert plain.stop_over_disable() == case.STOP_OVER_DISABLE


def test_rate_change_before_the_reference_is_invalid_with_a_kept_numbering():
    _, second, _ = kept("time_base_keep_rate_before_reference")
    early = second.entry_of(33536)
    effective = early["descriptor"].effective_time
    assert effective == second.frame_reference - second.frame_period
    statuses = [report["statuses"] for report in second.expected_reports]
    assert statuses == [[spec.STATUS["invalid"]], [spec.STATUS["rate_change"]], [spec.STATUS["crc_pass"]]]

    # At every stream time the model allows, the change lies beyond the newest marker and beyond
    # the setup margin, so only the rule of whole frames from FRAME_REF rejects it
    low, high = second.settings["stream_lag"]
    post = early["post_tick"]
    allowance = second.settings["check_allowance"]
    margin = second.settings["setup_margin"]
    latest = post + allowance - low
    newest = second.frame_reference - 2 * second.frame_period
    assert latest < effective - margin and latest < newest + second.frame_period
    grid_only = plan.TimePlan(newest, second.frame_period, margin, second.uw_lengths)
    assert grid_only.check(early["descriptor"], post - second.frame_period - high, latest)[0] == "rate_change"


def test_restarted_stream_drops_the_queue_and_renumbers():
    first, second, old, new = restarted("time_base_keep_channelizer_restart")
    period = first.frame_period
    delay = second.settings["channel_delay"]
    restart = second.restart_tick(new)
    assert restart == new["tick"][0] + delay - 1
    assert new["tick"][0] == second.frame_reference - period
    assert old["tick"][-1] < restart <= old["tick"][-1] + 4
    assert new["tick"][0] + delay < second.settings["counter_start"]
    assert not second.settings["stream_lag"]

    # The new markers carry their own numbers, far from those of the kept numbering
    markers = (new["tuser"] & 1) == 1
    frames = (new["tick"][markers] - second.frame_reference) // period
    assert np.array_equal(new["tuser"][markers] >> 1, (4660 + frames) & 0xFFFF)
    kept_number = (second.frame_reference - first.frame_reference) // period
    offset = 4660 - kept_number
    assert offset > 0

    # Placed by its cycle, the change one frame after the reference is in time; placed by the
    # kept numbering, the stream time would be that many frames ahead and the change late
    change = second.entry_of(33553)
    statuses = [report["statuses"] for report in second.expected_reports]
    assert statuses == [[spec.STATUS["rate_change"]], [spec.STATUS["crc_pass"]]]
    reference = second.frame_reference
    margin = second.settings["setup_margin"]
    again = plan.TimePlan(reference, period, margin, second.uw_lengths)
    ahead = change["post_tick"] - delay + offset * period
    assert again.check(change["descriptor"], ahead, ahead)[0] == "late"
    payload, ok = receiver.decode_transmission(second, new, second.transmissions[0])
    assert ok and np.array_equal(payload, second.transmissions[0]["payload"])


def test_restarted_stream_writes_its_own_file_and_tick(tmp_path):
    source = debug.with_base(definition("time_base_keep_channelizer_restart"), CASES)
    registers = written(source, "restart", tmp_path)
    second_config = config_of(tmp_path / "after_enable")
    assert (tmp_path / "after_enable" / "samples.txt").exists()
    assert second_config["stream_restarted"] == "1" and second_config["stream_carried"] == "0"
    _, second, _, new = restarted("time_base_keep_channelizer_restart")
    assert int(second_config["restart_tick"], 16) == second.restart_tick(new)
    delay = second.settings["channel_delay"]
    assert (int(second_config["stream_lag_low"], 16), int(second_config["stream_lag_high"], 16)) == (delay, delay + spec.NUM_CARRIERS)
    enabled = (new["carrier"] == 0) & (new["tick"] >= second.frame_start(1))
    assert int(second_config["enabled_samples"], 16) == np.count_nonzero(enabled)
    dropped = registers.address("SAMPLES_DROPPED")
    assert not any(line.startswith(f"R {dropped:x} ") for line in open(tmp_path / "after_enable" / "final.txt"))


def test_restart_refuses_a_numbering_that_runs_on():
    source = debug.with_base(definition("time_base_keep_channelizer_restart"), CASES)
    source = reenable.place_pending_changes(source)
    source["settings"]["reenable"] = 1
    first = debug.new_case(source)
    first.build_plan()
    frames = reenable.reference_frames(first)
    same = copy.deepcopy(source)
    same["after_enable"]["settings"]["first_frame_number"] = frames
    with pytest.raises(case.CaseError, match="numbers its frames"):
        reenable.restarted_parts(same, first)
    unkept = copy.deepcopy(source)
    unkept["settings"]["keep_stream"] = False
    with pytest.raises(case.CaseError, match="needs keep_stream"):
        reenable.build(unkept, "/nonexistent", None)

import json
import os

import numpy as np
import pytest

from pbd_model import case, debug, receiver, regmap, replay, spec

ROOT = os.path.join(os.path.dirname(__file__), "..", "..", "..")
CASES = os.path.join(ROOT, "dv", "tests", "cases")
HEADER = os.path.join(ROOT, "sw", "pbd_regs.h")
DEBUG_CASES = sorted(
    name[:-5] for name in os.listdir(CASES) if name.endswith(".json") and "debug" in json.load(open(os.path.join(CASES, name)))
)


def load(name):
    with open(os.path.join(CASES, name + ".json")) as handle:
        return debug.with_base(json.load(handle), CASES)


def test_debug_registers_fit_the_window_without_overlap():
    used = {}
    for name, (offset, count, stride) in debug.REGISTERS.items():
        for index in range(count):
            address = offset + stride * index
            assert 0x0800 <= address <= 0x0FFC and address % 4 == 0
            assert address not in used, f"{name} overlaps {used.get(address)}"
            used[address] = name


def test_header_agrees_with_the_register_table():
    registers = regmap.RegisterMap(HEADER)
    for name, (offset, count, stride) in debug.REGISTERS.items():
        for index in range(count):
            assert debug.address(registers, name, index) == offset + stride * index
    with pytest.raises(IndexError):
        debug.address(registers, "MON_CTRL", 4)


def test_context_layout_is_dense_and_round_trips():
    bits = set()
    for _, low, width in debug.CONTEXT_FIELDS:
        span = set(range(low, low + width))
        assert not bits & span
        bits |= span
    assert bits == set(range(179))
    fields = {"valid": 1, "carrier": 5, "sequence": 0xBEEF, "tag": 0x1234, "index": 77, "rate": 3, "modulation": 2,
              "rate_index": 9, "start": 0xDEADBEEF, "end": 0x01234567, "zc": 192, "k_prime": 1920, "e": 4000}
    value, mask = debug.pack_fields(fields, debug.CONTEXT_FIELDS)
    assert mask == (1 << 179) - 1
    for name, low, width in debug.CONTEXT_FIELDS:
        assert (value >> low) & ((1 << width) - 1) == fields[name]


def test_granularity_words():
    words = debug.granularity_words({"DECODE_JOB": "burst", "PAYLOAD_OUT": "transaction", "OUTCOME_DATAPATH": "burst"})
    assert words == [2 << 6, 1 << 12, 1]


@pytest.mark.parametrize("name", DEBUG_CASES)
def test_debug_programs_build(name):
    built = debug.DebugCase(load(name))
    built.build_plan()
    lines = built.program_lines(regmap.RegisterMap(HEADER))
    assert lines and all(line.split()[0] in {"T", "B", "N", "S", "WS", "H", "C", "PE", "SC", "W", "R", "G", "EO",
                                              "I", "E", "M", "Q", "Z", "PM", "BB", "QL", "EW", "P"} for line in lines)
    contexts = built.context_lines()
    assert sum(line.startswith("A ") for line in contexts) == len(built.accepted)


def test_context_fields_of_eight_carriers():
    built = debug.DebugCase(load("debug_stop_continue"))
    built.build_plan()
    index, burst = built.burst_by_tag(22)
    fields = burst["fields"]
    descriptor = burst["descriptor"]
    assert fields["carrier"] == 6 and fields["sequence"] == 0 and fields["index"] == index
    assert fields["rate"] == 3 and fields["modulation"] == spec.MODULATIONS["16APSK"] and fields["rate_index"] == 7
    assert fields["start"] == descriptor.start_time & 0xFFFFFFFF
    assert fields["end"] == (descriptor.start_time + (burst["times"].total_symbols - 1) * 16) & 0xFFFFFFFF
    assert fields["k_prime"] == 924 and fields["zc"] == 96 and fields["e"] == descriptor.data_symbols * 4


def test_monitor_hits_need_a_clear_margin():
    built = debug.DebugCase(load("debug_monitor_metadata"))
    built.build_plan()
    tag = {index: burst["descriptor"].tag for index, burst in built.accepted.items()}

    # Thresholds well away from every burst's bounds
    assert [tag[i] for i in built.monitor_hits({"source": "ESN0", "metric_mode": "below", "threshold": 8 * 256})] == [65]
    frequency = round(0.01 * (1 << 24))
    assert [tag[i] for i in built.monitor_hits({"source": "COARSE", "metric_mode": "at_least", "threshold": frequency})] == [64]
    assert [tag[i] for i in built.monitor_hits({"source": "RESULT", "status": 1, "metric_mode": "at_least", "threshold": 8})] == [67]
    assert [tag[i] for i in built.monitor_hits({"source": "DETECT", "status": 2})] == [68]
    assert [tag[i] for i in built.monitor_hits({"source": "PAYLOAD", "carrier": 0})] == [64, 69]

    # A threshold inside one burst's bounds has no fixed outcome
    with pytest.raises(case.CaseError):
        built.monitor_hits({"source": "ESN0", "metric_mode": "at_least", "threshold": 12 * 256})
    with pytest.raises(case.CaseError):
        built.monitor_hits({"source": "RESULT", "metric_mode": "at_least", "threshold": 8})


def test_hopeless_burst_fails_and_the_others_decode():
    built = debug.DebugCase(load("debug_monitor_metadata"))
    built.build_plan()
    stream = built.build_stream()
    for burst in built.transmissions:
        select = stream["carrier"] == burst["carrier"]
        ticks = stream["tick"][select]
        samples = stream["i"][select] + 1j * stream["q"][select]
        sample = spec.sample_ticks(burst["rate"])
        first = np.searchsorted(ticks, burst["first_symbol_tick"] - 4096 * sample)
        position = (burst["first_symbol_tick"] - ticks[first]) / sample
        symbols = receiver.receive(samples[first:], position, len(burst["symbols"]), burst["amplitude"],
                                   burst["frequency"], burst["phase"])
        descriptor = burst["descriptor"]
        indices = receiver.data_positions(built.uw_lengths[descriptor.uw_index], descriptor.data_symbols,
                                          descriptor.pilot_pitch, descriptor.pilot_length)
        noise = (built.settings["noise_rms"] / burst["amplitude"]) ** 2
        _, ok = receiver.decode_burst(symbols[indices], descriptor, burst["modulation"], noise,
                                      built.apsk_ratio[descriptor.rate_index], built.apsk_labels[descriptor.rate_index])
        assert ok == (descriptor.tag != 67), f"burst {descriptor.tag}"


def test_single_step_counts_every_decoded_burst():
    built = debug.DebugCase(load("debug_single_step"))
    built.build_plan()
    stop = built.tick_in_burst(16, 0.5)
    assert built.step_units("DECODE_JOB", stop) == 16
    with pytest.raises(case.CaseError):
        built.step_units("DECODE_JOB", built.tick_in_burst(24, 0.9))


def test_single_steps_count_across_the_program():
    built = debug.DebugCase(load("debug_step_then_burst_stop"))
    built.build_plan()
    lines = built.program_lines(regmap.RegisterMap(HEADER))
    assert [line for line in lines if line.split()[0] == "SC"] == ["SC 1", "SC 2"]
    assert lines[-1] == "E 4"


@pytest.mark.parametrize("name", ["debug_stop_continue", "debug_stop_frames", "debug_single_step"])
def test_debug_cases_keep_their_base_stream(name):
    definition = load(name)
    with open(os.path.join(CASES, json.load(open(os.path.join(CASES, name + ".json")))["base"] + ".json")) as handle:
        base = json.load(handle)
    stopped = debug.DebugCase(definition)
    stopped.build_plan()
    plain = case.Case(base)
    plain.build_plan()
    first, second = stopped.build_stream(), plain.build_stream()
    for column in first:
        assert np.array_equal(first[column], second[column])
    payloads = {(p["carrier"], p["tag"]): p["data"] for p in plain.expected_payloads}
    assert {(p["carrier"], p["tag"]): p["data"] for p in stopped.expected_payloads} == payloads


def test_readback_follows_the_register_map():
    assert debug.readback("DBG_CTRL", 0, 0xFFFFFFF8) == 0x00200100
    assert debug.readback("DBG_CTRL", 0, 0x00150007) == 0x00150000
    assert debug.readback("DBG_STATUS", 0, 0x7F00) == 0
    assert debug.readback("DBG_GRANULARITY", 0, 0x1B1B1B1B) == 0x18181818
    assert debug.readback("DBG_GRANULARITY", 2, 0xAAAAAAAA) == 0x2
    assert debug.readback("MON_CTRL", 1, 0xFFFFFFFF) == 0x1071
    assert debug.readback("MON_MATCH", 3, 0x12345678) == 0x5670
    assert debug.readback("MON_HITS", 0, 0xFFFFFFFF) == 0
    assert debug.readback("DBG_READ_SELECT", 0, 0xFFFFFFFF) == 0x1F07


def test_register_sweep_covers_every_debug_register():
    registers = regmap.RegisterMap(HEADER)
    built = debug.DebugCase(load("debug_apb_registers"))
    built.build_plan()
    lines = built.sweep_lines(registers)
    assert lines[0] == f"BB {len(lines) - 1:x}"
    written = {int(line.split()[1], 16) for line in lines[1:] if line.startswith("W ")}
    read = {int(line.split()[1], 16) for line in lines[1:] if line.startswith("R ")}
    for name, (offset, count, stride) in debug.REGISTERS.items():
        for index in range(count):
            assert offset + stride * index in written & read, name
    errors = [line for line in lines if line.startswith("E")]
    assert len(errors) == 2 * (len(debug.UNMAPPED_DEBUG) + 2)


def test_live_readout_names_the_bursts_in_flight():
    built = debug.DebugCase(load("debug_apb_registers"))
    built.build_plan()
    tick = built.tick_in_burst(27, 0.5)
    live = built.live_bursts(tick)
    assert live and all(built.accepted[index]["times"].end > tick for index in live)
    assert any(built.accepted[index]["descriptor"].tag == 27 for index in live)


def test_replayed_case_plays_the_same_stimulus(tmp_path):
    registers = regmap.RegisterMap(HEADER)
    definition = load("debug_stop_same_reports")
    definition["name"] = "debug_stop_same_reports"
    replay.build(definition, str(tmp_path), registers)
    first = dict(line.split() for line in open(tmp_path / "config.txt"))
    second = dict(line.split() for line in open(tmp_path / "stopped" / "config.txt"))
    shift = int(second["counter_start"], 16) - int(first["counter_start"], 16)
    assert shift > 0 and shift % int(first["frame_period"], 16) == 0
    assert first["replay"] == "1" and second["replay"] == "0"
    assert (tmp_path / "stopped" / "debug.txt").exists() and not (tmp_path / "debug.txt").exists()
    statistics = [line.split()[1] for line in open(tmp_path / "statistics.txt")]
    assert "MAX_LATENCY" not in statistics and "REPORT_COUNT_0" in statistics


def test_replay_refuses_a_changed_stimulus():
    definition = load("debug_stop_same_reports")
    with pytest.raises(case.CaseError):
        replay.split({**definition, "same_as_unstopped": {"seed": 2}})
    with pytest.raises(case.CaseError):
        replay.split({**definition, "settings": {**definition["settings"], "reset_at": 1000}})
    with pytest.raises(case.CaseError):
        replay.split({key: value for key, value in definition.items() if key != "debug"})
    unstopped, stopped = replay.split(definition)
    assert "debug" not in unstopped and stopped["debug"] == definition["debug"]
    assert stopped["settings"]["latency_limit"] == definition["same_as_unstopped"]["latency_limit"]


def test_repeat_steps_are_expanded_in_place():
    program = [{"op": "stop"}, {"op": "repeat", "count": 2, "steps": [{"op": "hold", "cycles": 1}, {"op": "continue"}]},
               {"op": "end_of_run"}]
    expanded = debug.expand_repeats(program)
    assert [step["op"] for step in expanded] == ["stop", "hold", "continue", "hold", "continue", "end_of_run"]
    assert expanded[1] is not expanded[3]


def test_held_period_case_steps_through_short_last_periods():
    from pbd_model import modem, randomplan
    definition = randomplan.expand(load("debug_step_held_period"))
    built = debug.DebugCase(definition)
    built.build_plan()
    assert {carrier: entries for carrier, entries in built.rate_plan.items()} == {0: [[1, 2]], 1: [[1, 2]], 2: [[1, 2]]}
    for _, burst in built.accepted.items():
        settings, times = burst["burst"], burst["times"]
        assert times.total_symbols <= 400 and 18.0 <= settings["esn0_db"] <= 24.0
    _, apsk = built.burst_by_tag(1282)
    _, qpsk = built.burst_by_tag(1280)
    assert apsk["descriptor"].pilot_pitch == 1 and apsk["descriptor"].pilot_length == 1
    assert apsk["descriptor"].payload_bits == 54 and apsk["descriptor"].data_symbols == 30
    assert built.uw_lengths[apsk["descriptor"].uw_index] == 128
    assert qpsk["descriptor"].payload_bits == 151 and qpsk["descriptor"].data_symbols == 98
    assert built.uw_lengths[qpsk["descriptor"].uw_index] == 32 and qpsk["descriptor"].pilot_pitch == 24
    assert qpsk["descriptor"].data_symbols % qpsk["descriptor"].pilot_pitch == 2
    steps = [(step["op"], step.get("gate")) for step in built.program if step["op"] == "single_step"]
    assert steps[:3] == [("single_step", "POOL_SAMPLE"), ("single_step", "COARSE_METRICS"), ("single_step", "DATAPATH_READ")]
    assert len(steps) == 83 and modem.pilot_blocks(98, 24) == 5

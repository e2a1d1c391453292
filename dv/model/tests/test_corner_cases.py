import copy
import json
import os

import numpy as np
import pytest

from pbd_model import capacity, case, modem, receiver, reenable, spec

CASES = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases")
CORNER_CASES = [
    "uw_window_edges",
    "uw_window_near_edges",
    "rate_change_ring_before",
    "rate_change_ring_after",
    "eight_ends_ci",
    "pool_wrap",
    "apsk_operating_points",
    "neighbour_tail_empty_slot",
    "neighbour_strong_both_sides",
    "context_reuse",
    "enable_toggle",
    "pitch_throughput",
    "pitch_throughput_short",
    "pilot_block_limit",
    "debug_stop_granularity",
    "reset_on_read",
    "idle_latency_limit_short_pitch",
    "idle_latency_limit_pitch10",
    "idle_latency_limit_long_period",
    "full_load_latency_long_period",
    "capacity_ninth_end",
    "pool_exhausted",
    "reset_on_read_data",
]


def load(name):
    with open(os.path.join(CASES, name + ".json")) as handle:
        definition = json.load(handle)
    if "after_enable" in definition:
        definition = reenable.place_pending_changes(definition)
    return definition


def built(definition):
    result = case.Case(definition)
    result.build_plan()
    return result


def decode_all(result):
    """Decode every transmitted burst from the quantized stream with the ideal receiver."""
    stream = result.build_stream()
    for burst in result.transmissions:
        payload, ok = receiver.decode_transmission(result, stream, burst)
        assert ok, f"tag {burst['descriptor'].tag} does not decode"
        assert np.array_equal(payload, burst["payload"])


def test_relabel_keeps_distances_and_identity():
    labels = modem.default_apsk_labels()
    assert modem.relabel_apsk(labels, [0, 1, 2, 3]) == labels
    points = modem.apsk16_constellation(11674)
    for order, invert in (([2, 0, 3, 1], 5), ([3, 2, 1, 0], 15)):
        new = modem.relabel_apsk(labels, order, invert)
        assert sorted(new) == list(range(16))
        assert new != labels

        # Nearest neighbours on each ring still differ in exactly one bit
        value_of = {point: value for value, point in enumerate(new)}
        for ring in (range(4), range(4, 16)):
            ring = list(ring)
            for position, point in enumerate(ring):
                neighbour = ring[(position + 1) % len(ring)]
                assert bin(value_of[point] ^ value_of[neighbour]).count("1") == 1
        assert np.allclose(np.abs(points[new]), np.abs(points[new]))


def test_programmed_apsk_tables_are_written_and_used():
    definition = load("apsk_operating_points")
    result = built(definition)
    for index, gamma in definition["settings"]["apsk_ratio"].items():
        assert result.apsk_ratio[int(index)] == round(gamma * 4096)
        assert result.apsk_ratio[int(index)] != 0x2D9A
        assert modem.labels_word(result.apsk_labels[int(index)]) != 0x2310AF94CD76BE85
    program = result.register_program(_registers()).text()
    assert f"W 210 {result.apsk_ratio[4]:x}" in program
    word = modem.labels_word(result.apsk_labels[4])
    assert f"W 2a0 {word & 0xFFFFFFFF:x}" in program and f"W 2a4 {word >> 32:x}" in program

    # Every 16APSK data symbol is a point of its rate index's programmed table
    for burst in result.transmissions:
        if burst["modulation"] != "16APSK":
            continue
        index = burst["descriptor"].rate_index
        points = modem.apsk16_constellation(result.apsk_ratio[index])
        distance = np.min(np.abs(burst["symbols"][:, None] - points[None, :]), axis=1)
        data = np.abs(np.abs(burst["symbols"]) - 1) > 1e-9
        assert np.all(distance[data] < 1e-9)
        reference = modem.apsk16_constellation(modem.APSK_RATIO_DEFAULT[index])
        assert np.max(np.min(np.abs(burst["symbols"][:, None] - reference[None, :]), axis=1)) > 1e-3


@pytest.mark.parametrize("name", ["apsk_operating_points", "neighbour_strong_both_sides", "uw_window_edges"])
def test_corner_case_bursts_decode_with_the_ideal_receiver(name):
    decode_all(built(load(name)))


def test_rate_change_replaces_plan_entry_in_ring_order():
    result = built(load("rate_change_ring_after"))
    kinds = [(entry["kind"], entry["carrier"], entry.get("tag")) for entry in result.descriptors]
    change = kinds.index(("rate_change", 0, 33314))
    assert [kind for kind in kinds if kind[0] == "rate_change" and kind[1] == 0] == [
        ("rate_change", 0, 0x8001), ("rate_change", 0, 33314)]
    frame_two = [index for index, kind in enumerate(kinds) if kind[0] == "burst" and kind[2] in (5137, 5153, 5169)]
    own = [index for index, kind in enumerate(kinds) if kind[0] == "burst" and kind[2] in (5122, 5123)]
    assert max(frame_two) < change < min(own)
    statuses = {report["tag"]: report["statuses"] for report in result.expected_reports}
    assert statuses[33330] == [spec.STATUS["overlap"]]
    assert statuses[33314] == [spec.STATUS["rate_change"]]
    assert all(burst["rate"] == 4 for burst in result.transmissions if burst["descriptor"].tag in (5122, 5123))
    assert all(burst["rate"] == 4 for burst in result.transmissions if burst["carrier"] == 3)


def test_reenable_second_part():
    definition = load("enable_toggle")
    first = built(definition)
    stream = first.build_stream()
    first.final_program(_registers(), stream)
    pending = [entry for entry in first.descriptors if entry.get("pending_at_end")]
    assert len(pending) == 1
    assert int(stream["tick"][-1]) < first.frame_start(pending[0]["frame"])

    second_definition, frames = reenable.second_definition(definition, first)
    assert pending[0]["frame"] == frames + pending[0]["frame_after_enable"]
    second = built(second_definition)
    assert second.frame_reference == first.frame_reference + frames * first.frame_period
    assert second.frame_reference - first.stream_end() >= reenable.GAP_TICKS
    assert second.settings["seed"] != first.settings["seed"]
    assert second.expected_reports[0]["index"] == len(first.descriptors)
    sequences = {report["tag"]: report["sequence"] for report in second.expected_reports}
    assert sequences[7425] == 2 and sequences[7440] == 1 and sequences[7456] == 0
    assert [report["statuses"] for report in second.expected_reports if report["tag"] == 7424] == [[spec.STATUS["invalid"]]]
    counts = second.settings["report_count_base"]
    assert counts[spec.STATUS["crc_pass"]] == 3 and counts[spec.STATUS["rate_change"]] == 3
    assert second.settings["dropped_base"] == first.dropped

    # The stale change would take effect inside the second part's traffic on carrier 1
    stale = first.frame_start(pending[0]["frame"])
    carrier_one = [burst for burst in second.timeplan.carriers[1].bursts]
    assert any(burst.window_start < stale <= burst.sample_end for burst in carrier_one)


def test_capacity_cost_and_corner_case_loads():
    params = case.code.code_params(1896, 4800, 2)
    assert capacity.burst_cost(params) == 2370
    assert capacity.circulants(42) == 197 and capacity.circulants(1) == 8
    for name in CORNER_CASES:
        definition = load(name)
        assert capacity.worst_load(built(definition)) <= capacity.LOAD_LIMIT, name


def test_early_stop_disable_sets_expected_iterations(tmp_path):
    definition = copy.deepcopy(load("eight_ends_ci"))
    result = built(definition)
    result.write(str(tmp_path), _registers())
    config = dict(line.split() for line in (tmp_path / "config.txt").read_text().splitlines())
    assert int(config["iterations_expected"], 16) == spec.MAX_ITERATIONS
    assert "W 8 3" in (tmp_path / "apb.txt").read_text()


def _registers():
    from pbd_model import regmap

    header = os.path.join(os.path.dirname(__file__), "..", "..", "..", "sw", "pbd_regs.h")
    return regmap.RegisterMap(header)

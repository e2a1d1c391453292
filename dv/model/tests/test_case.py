import copy
import json
import os

import numpy as np
import pytest

from pbd_model import case, code, receiver, regmap, spec

DEFINITION = {
    "name": "selfcheck",
    "carriers": {"0": [[1, 3]], "1": [[1, 4]]},
    "settings": {"seed": 3, "frame_period": 16384},
    "bursts": [
        {"carrier": 0, "frame": 1, "offset_samples": 100, "tag": 1, "payload_bits": 400, "code_rate": 0.5,
         "esn0_db": 6.0, "timing": 2.3, "frequency": 0.015, "phase": 1.0},
        {"carrier": 0, "frame": 1, "offset_samples": 1300, "tag": 2, "modulation": "8PSK", "payload_bits": 600,
         "code_rate": 0.6, "esn0_db": 12.0, "timing": -4.6, "frequency": -0.01, "phase": -2.0},
        {"carrier": 1, "frame": 1, "offset_samples": 120, "tag": 3, "modulation": "16APSK", "rate_index": 7,
         "payload_bits": 900, "code_rate": 0.75, "esn0_db": 13.0, "timing": 0.5, "frequency": 0.02, "phase": 0.3},
        {"carrier": 1, "frame": 1, "offset_samples": 600, "tag": 4, "payload_bits": 200, "rejected": "overlap"},
    ],
}


def test_stream_carries_decodable_bursts():
    built = case.Case(DEFINITION)
    built.build_plan()
    stream = built.build_stream()
    statuses = [report["statuses"] for report in built.expected_reports]
    assert statuses[:2] == [[spec.STATUS["rate_change"]]] * 2
    assert statuses[-1] == [spec.STATUS["overlap"]]
    assert len(built.transmissions) == 3
    for burst in built.transmissions:
        select = stream["carrier"] == burst["carrier"]
        ticks = stream["tick"][select]
        samples = stream["i"][select] + 1j * stream["q"][select]
        sample = spec.sample_ticks(burst["rate"])
        first = np.searchsorted(ticks, burst["first_symbol_tick"] - 4096 * sample)
        assert np.all(np.diff(ticks[first:]) == sample)
        position = (burst["first_symbol_tick"] - ticks[first]) / sample
        symbols = receiver.receive(samples[first:], position, len(burst["symbols"]), burst["amplitude"],
                                   burst["frequency"], burst["phase"])
        descriptor = burst["descriptor"]
        indices = receiver.data_positions(built.uw_lengths[descriptor.uw_index], descriptor.data_symbols,
                                          descriptor.pilot_pitch, descriptor.pilot_length)
        noise = (built.settings["noise_rms"] / burst["amplitude"]) ** 2
        payload, ok = receiver.decode_burst(symbols[indices], descriptor, burst["modulation"], noise,
                                            built.apsk_ratio[descriptor.rate_index],
                                            built.apsk_labels[descriptor.rate_index])
        assert ok
        assert np.array_equal(payload, burst["payload"])


def test_markers_and_rates():
    built = case.Case(DEFINITION)
    built.build_plan()
    stream = built.build_stream()
    for carrier, rate in ((0, 3), (1, 4)):
        select = stream["carrier"] == carrier
        ticks = stream["tick"][select]
        users = stream["tuser"][select]
        markers = ticks[(users & 1) == 1]
        assert np.all((markers - built.frame_reference) % built.frame_period == 0)
        assert list(users[(users & 1) == 1] >> 1)[:3] == [0, 1, 2]
        assert np.all(np.diff(ticks) == 1 << rate)
    assert np.all(np.diff(stream["tick"]) >= 0)


def test_accuracy_case_writes_channel_esn0(tmp_path):
    definition = copy.deepcopy(DEFINITION)
    definition["settings"]["esn0_accuracy_db"] = 0.5
    definition["bursts"] = [
        {"carrier": 0, "frame": 1, "offset_samples": 100, "tag": 1, "modulation": "8PSK", "payload_bits": 976,
         "data_symbols": 1000, "pilot_pitch": 128, "pilot_length": 1, "esn0_db": 8.0},
    ]
    built = case.Case(definition)
    built.build_plan()
    header = os.path.join(os.path.dirname(__file__), "..", "..", "..", "sw", "pbd_regs.h")
    built.write(str(tmp_path), regmap.RegisterMap(header))
    truths = [line.split() for line in (tmp_path / "expect.txt").read_text().splitlines() if line.startswith("E ")]
    assert truths == [["E", str(built.expected_reports[-1]["index"]), "2048"]]
    assert "esn0_accuracy 80" in (tmp_path / "config.txt").read_text().splitlines()


def test_accuracy_case_refuses_short_bursts():
    definition = copy.deepcopy(DEFINITION)
    definition["settings"]["esn0_accuracy_db"] = 0.5
    with pytest.raises(case.CaseError):
        case.Case(definition).build_plan()


@pytest.mark.parametrize(
    "name, data_symbols, smallest, largest",
    [
        ("idle_latency_one_period_zc8", 256, 8, 11),
        ("idle_latency_one_period_zc11", 256, 8, 11),
        ("idle_latency_two_periods", 512, 8, 22),
        ("idle_latency_two_periods_zc22", 512, 8, 22),
    ],
)
def test_idle_cases_span_the_lifting_sizes_of_all_rows(name, data_symbols, smallest, largest):
    # Find every lifting size that a QPSK burst of this length decodes over all 42 rows
    sizes = set()
    for payload_bits in range(spec.PAYLOAD_BITS_MIN, spec.PAYLOAD_BITS_MAX + 1):
        params = code.code_params(payload_bits, data_symbols, 2)
        if params.valid and params.rows == 42:
            sizes.add(params.zc)
    assert (min(sizes), max(sizes)) == (smallest, largest)

    # Check that the case sits at one end of that range
    with open(os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases", name + ".json")) as handle:
        burst = json.load(handle)["bursts"][0]
    params = code.code_params(burst["payload_bits"], burst["data_symbols"], 2)
    assert burst["data_symbols"] == data_symbols
    assert params.rows == 42 and params.zc in (smallest, largest)

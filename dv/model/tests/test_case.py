import numpy as np

from pbd_model import case, receiver, spec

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

import pytest

from pbd_model import case, esn0, modem


@pytest.mark.parametrize("modulation", ["QPSK", "8PSK", "16APSK"])
@pytest.mark.parametrize("data_symbols", [28, 1000])
@pytest.mark.parametrize("esn0_db", [0.0, 8.0, 17.0])
def test_deviation_matches_simulated_estimates(modulation, data_symbols, esn0_db):
    ratio = modem.APSK_RATIO_DEFAULT[7]
    mean, simulated = esn0.simulate_deviation_db(modulation, data_symbols, esn0_db, 1000, 17, ratio)
    stated = esn0.deviation_db(data_symbols, esn0_db, modulation, ratio)
    assert simulated == pytest.approx(stated, rel=0.08)
    assert abs(mean) < 0.25 * stated


def test_bound_narrows_with_burst_length():
    short = esn0.sanity_tolerance_db(28, 17.0)
    long = esn0.sanity_tolerance_db(1000, 17.0)
    assert short > 3.0
    assert long < 1.5


@pytest.mark.parametrize("modulation", ["QPSK", "8PSK", "16APSK"])
@pytest.mark.parametrize("esn0_db", [0.0, 5.0, 10.0, 15.0])
def test_two_db_error_fails_at_1000_symbols(modulation, esn0_db):
    ratio = modem.APSK_RATIO_DEFAULT[7]
    assert esn0.sanity_tolerance_db(1000, esn0_db, modulation, ratio) < 2.0


def test_case_reports_carry_the_stated_bound():
    definition = {
        "carriers": {"0": [[1, 3]]},
        "settings": {"seed": 4, "frame_period": 65536},
        "bursts": [
            {"carrier": 0, "frame": 1, "offset_samples": 100, "tag": 1, "payload_bits": 24, "data_symbols": 28,
             "uw_index": 3, "pilot_pitch": 28, "esn0_db": 17.0},
            {"carrier": 0, "frame": 1, "offset_samples": 1200, "tag": 2, "payload_bits": 976, "data_symbols": 1000,
             "uw_index": 2, "pilot_pitch": 200, "esn0_db": 8.0},
        ],
    }
    built = case.Case(definition)
    built.build_plan()
    reports = [report for report in built.expected_reports if report["measured"]]
    assert len(reports) == 2
    for report, (symbols, esn0_db) in zip(reports, [(28, 17.0), (1000, 8.0)]):
        tolerance = esn0.sanity_tolerance_db(symbols, esn0_db)
        low, high = report["esn0"]
        assert high == pytest.approx(esn0_db + tolerance)
        assert low == pytest.approx(min(esn0_db, 15.0) - tolerance)

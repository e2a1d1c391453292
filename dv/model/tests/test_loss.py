import importlib.util
import math
from pathlib import Path

import numpy as np
import pytest
from scipy import stats

SCRIPT = Path(__file__).resolve().parents[3] / "scripts" / "loss.py"
spec = importlib.util.spec_from_file_location("loss_script", SCRIPT)
loss = importlib.util.module_from_spec(spec)
spec.loader.exec_module(loss)


@pytest.mark.parametrize("errors, packets", [(0, 2016), (1, 252), (20, 2000), (57, 2016), (252, 252)])
def test_interval_meets_binomial_tails(errors, packets):
    low, high = loss.clopper_pearson(errors, packets)
    assert low <= errors / packets <= high
    if errors > 0:
        assert stats.binom.sf(errors - 1, packets, low) == pytest.approx(0.025, rel=1e-6)
    else:
        assert low == 0.0
    if errors < packets:
        assert stats.binom.cdf(errors, packets, high) == pytest.approx(0.025, rel=1e-6)
    else:
        assert high == 1.0


def test_crossing_exact_on_log_linear_curve():
    # Build a curve that falls two decades a dB and crosses 1% at 2.73 dB
    points = [(x, 0.01 * 10 ** (-2 * (x - 2.73))) for x in (2.2, 2.4, 2.6, 2.8, 3.0)]
    assert loss.crossing(points) == pytest.approx(2.73, abs=1e-9)


def test_crossing_takes_first_bracket_and_none_outside():
    assert loss.crossing([(1.0, 0.05), (1.2, 0.02)]) is None
    assert loss.crossing([(1.0, 0.005), (1.2, 0.002)]) is None
    bumpy = [(1.0, 0.03), (1.2, 0.008), (1.4, 0.011), (1.6, 0.001)]
    assert 1.0 < loss.crossing(bumpy) < 1.2


def test_crossing_interval_covers_true_point():
    # Draw counts from a curve of three decades a dB at 2,016 packets a point
    rng = np.random.default_rng(3)
    truth = 2.73
    grid = [2.2, 2.4, 2.6, 2.8, 3.0]
    rate = [0.01 * 10 ** (-3 * (x - truth)) for x in grid]
    covered, widths = 0, []
    trials = 200
    for _ in range(trials):
        rows = [(x, int(rng.binomial(2016, p)), 2016) for x, p in zip(grid, rate)]
        centre, low, high = loss.curve_crossing(rows)
        assert low <= centre <= high
        covered += low <= truth <= high
        widths.append(high - low)
    assert covered / trials >= 0.95
    assert np.median(widths) < 0.2


def test_count_log_counts_bursts_only():
    lines = ["[100] report 0 type 2 status 8 carrier 0 tag 8010 seq", "[200] report 1 type 1 status 0 carrier 0 tag 0000 seq",
             "[300] report 2 type 1 status 1 carrier 1 tag 002a seq", "[400] report 3 type 1 status 2 carrier 2 tag 0003 seq",
             "statistics: 1 missed, 0 false detections, 4 reports outside bounds", "TEST PASSED"]
    assert loss.count_log("\n".join(lines), 3) == (3, 2, [3, 42])


@pytest.mark.parametrize("change", ["no_pass", "no_statistics", "short", "status"])
def test_count_log_refuses_incomplete_logs(change):
    lines = ["[200] report 1 type 1 status 0 carrier 0 tag 0000 seq", "[300] report 2 type 1 status 1 carrier 1 tag 0001 seq",
             "statistics: 0 missed, 0 false detections, 0 reports outside bounds", "TEST PASSED"]
    if change == "no_pass":
        lines.pop()
    elif change == "no_statistics":
        lines.pop(2)
    elif change == "short":
        lines.pop(0)
    else:
        lines[0] = "[200] report 1 type 1 status 4 carrier 0 tag 0000 seq"
    with pytest.raises(loss.RunError):
        loss.count_log("\n".join(lines), 2)


def test_shard_seeds_are_distinct():
    seeds = {loss.shard_seed(500, curve, x / 10, shard)
             for curve in loss.CURVES for x in range(0, 160, 1) for shard in range(50)}
    assert len(seeds) == len(loss.CURVES) * 160 * 50
    assert math.isclose(loss.shard_seed(500, "qpsk_r12", 2.6, 0), loss.shard_seed(500, "qpsk_r12", 2.6000001, 0))


def test_model_chain_reads_the_played_samples(tmp_path):
    from pbd_model import build, floatref, regmap

    definition = loss.case_definition("apsk16_r34", 12.0, 6, loss.shard_seed(500, "apsk16_r34", 12.0, 0))
    registers = regmap.RegisterMap(str(loss.ROOT / "sw" / "pbd_regs.h"))
    build.build_one(dict(definition, name="played"), str(tmp_path), registers)
    played = np.loadtxt(tmp_path / "samples.txt", dtype=str, usecols=(0, 3))
    _, stream = floatref.case_stream(definition)
    words = (stream["q"] & 0xFFF) << 12 | (stream["i"] & 0xFFF)
    assert list(played[:, 0]) == [f"{tick:x}" for tick in stream["tick"]]
    assert list(played[:, 1]) == [f"{word:06x}" for word in words]

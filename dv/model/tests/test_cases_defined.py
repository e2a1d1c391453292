import json
import os

import pytest

from pbd_model import case, debug, randomplan, reenable

CASES = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases")
NAMES = sorted(name[:-5] for name in os.listdir(CASES) if name.endswith(".json"))


@pytest.mark.parametrize("name", NAMES)
def test_case_outcomes_match_intent(name):
    with open(os.path.join(CASES, name + ".json")) as handle:
        definition = debug.with_base(json.load(handle), CASES)
    if "random" in definition:
        definition = randomplan.expand(definition)
    if "slots" in definition:
        pytest.skip("long statistical run, built by its own target")
    if "after_enable" in definition:
        definition = reenable.place_pending_changes(definition)
    built = case.Case(definition)
    built.build_plan()
    error_index = built.settings["read_error_index"]
    fetched = len(built.descriptors) if error_index < 0 else error_index
    if built.settings["write_error_index"] >= 0:
        fetched = min(fetched, built.settings["write_error_index"])
    assert len(built.expected_reports) == fetched

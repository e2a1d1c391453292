"""Second part of a case that clears ENABLE after its first part and sets it again."""

import copy

from . import case, spec

# Ticks left after the first part's stream for its last reports, the final register checks,
# clearing ENABLE and waiting for idle
GAP_TICKS = 60000


def second_definition(definition, first):
    """Definition of the part after re-enable, from the built first part.

    Clearing ENABLE returns every carrier to disabled with no pending change, and the next enable
    takes a new frame reference from the first frame pulse after it. The second part therefore
    starts from a fresh time plan on the same frame grid (so a stale pending change of the first
    part would fall on one of its frames), with the channelizer numbering frames from
    first_frame_number again. Ring indices, sequence numbers and statistics run on from the first
    part, because only a reset clears them.
    """
    second = copy.deepcopy(definition["after_enable"])
    second.setdefault("name", definition.get("name", "case") + "/after_enable")
    settings = dict(definition.get("settings", {}))
    settings.pop("reenable", None)

    # The clear of ENABLE, the stop around it and the pulses of the first part do not repeat
    for name in ("disable", "extra_pulse", "missing_pulse", "stop_over_disable"):
        settings.pop(name, None)
    # Draw new payloads, so that a payload left over from the first part cannot pass
    settings["seed"] = settings.get("seed", case.DEFAULTS["seed"]) + 1000
    settings.update(second.get("settings", {}))
    frames = reference_frames(first)
    reference = first.frame_reference + frames * first.frame_period
    settings["frame_period"] = first.frame_period
    settings["counter_start"] = reference - first.settings["reference_delay"]
    settings["index_base"] = first.settings["index_base"] + len(first.descriptors)
    settings["sequence_base"] = {str(carrier): first.timeplan.sequence[carrier] for carrier in range(spec.NUM_CARRIERS)}
    counts = list(first.settings["report_count_base"])
    for report in first.expected_reports:
        assert len(report["statuses"]) == 1, "the first part must have exact outcomes"
        counts[report["statuses"][0]] += 1
    settings["report_count_base"] = counts
    settings["dropped_base"] = first.settings["dropped_base"] + first.dropped
    second["settings"] = settings
    return second, frames


def reference_frames(first):
    """Frames from the first reference to the reference after re-enable."""
    reference_delay = first.settings["reference_delay"]
    return -(-(first.stream_end() + GAP_TICKS + reference_delay - first.frame_reference) // first.frame_period)


def place_pending_changes(definition):
    """Put rate changes that are still pending at the disable on a frame of the second part.

    Such an entry names "frame_after_enable", a frame counted from the reference after
    re-enable, and must be marked pending_at_end so that it does not lengthen the first part.
    """
    definition = copy.deepcopy(definition)
    pending = [change for change in definition.get("rate_changes", []) if "frame_after_enable" in change]
    for change in pending:
        assert change.get("pending_at_end"), "a change pending at the disable must not lengthen the stream"
        change["frame"] = 1 << 14
    trial = case.Case(definition)
    trial.build_plan()
    frames = reference_frames(trial)
    for change in pending:
        change["frame"] = frames + change["frame_after_enable"]
    return definition

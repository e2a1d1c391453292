"""A case played twice, unstopped and then with its debug program, with a reset between."""

import copy
import os

from . import case, debug

# Ticks left after the unstopped run's stream for its drain, its final checks and the reset,
# before the stopped run starts
GAP_TICKS = 16384

# Settings that the stopped run may change, because none of them reaches the stimulus
STOPPED_SETTINGS = ("latency_limit", "watchdog")

# Definition keys that would give the two runs different stimulus or a different flow
REFUSED_KEYS = ("after_enable", "random", "slots")
REFUSED_SETTINGS = ("reset_at", "disable", "read_error_index", "write_error_index", "reenable",
                    "statistics", "payload_hold", "read_hold", "write_hold")


def split(definition):
    """Definitions of the unstopped run and of the stopped run, before the time shift."""
    for key in REFUSED_KEYS:
        if key in definition:
            raise case.CaseError(f"a replayed case cannot have {key}")
    for key in REFUSED_SETTINGS:
        if definition.get("settings", {}).get(key):
            raise case.CaseError(f"a replayed case cannot set {key}")
    if not definition.get("debug"):
        raise case.CaseError("a replayed case needs a debug program for its stopped run")
    changes = dict(definition["same_as_unstopped"])
    for key in changes:
        if key not in STOPPED_SETTINGS:
            raise case.CaseError(f"the stopped run cannot change {key}")

    unstopped = copy.deepcopy(definition)
    unstopped.pop("debug")
    unstopped.pop("same_as_unstopped")
    unstopped.setdefault("settings", {})["replay"] = 1

    stopped = copy.deepcopy(definition)
    stopped.pop("same_as_unstopped")
    stopped.setdefault("settings", {}).update(changes)
    return unstopped, stopped


def shift_frames(first):
    """Whole frames from the unstopped run's reference to the stopped run's."""
    end = first.stream_end() + GAP_TICKS
    return -(-(end - first.frame_reference) // first.frame_period)


def statistics_lines(registers):
    """Statistics that must end with the same values in both runs, MAX_LATENCY left out."""
    lines = []
    for status in range(registers.value("REPORT_STATUSES")):
        lines.append(f"{registers.address('REPORT_COUNT', status):x} REPORT_COUNT_{status}")
    for name in ("REPORTS_DISCARDED", "SAMPLES_DROPPED", "PAGES_IN_USE"):
        lines.append(f"{registers.address(name):x} {name}")
    return "\n".join(lines) + "\n"


def shifted(value, shift):
    return {key: item + shift if key in ("last_symbol_tick", "end_tick") else item
            for key, item in value.items() if key != "latency_limit"}


def check_same_stimulus(first, second, first_dir, second_dir, shift):
    """Refuse the pair unless the stopped run plays the unstopped run's files, shifted in time."""
    if len(first.descriptors) != len(second.descriptors):
        raise case.CaseError("the two runs have different descriptor counts")
    for one, other in zip(first.descriptors, second.descriptors):
        moved = copy.deepcopy(one["descriptor"])
        if hasattr(moved, "start_time"):
            moved.start_time += shift
        else:
            moved.effective_time += shift
        if moved != other["descriptor"] or one["index"] != other["index"] or one["post_tick"] + shift != other["post_tick"]:
            raise case.CaseError(f"descriptor {one['index']} differs between the two runs")
    if [shifted(report, shift) for report in first.expected_reports] != [
            shifted(report, 0) for report in second.expected_reports]:
        raise case.CaseError("the two runs expect different reports")
    if first.expected_payloads != second.expected_payloads:
        raise case.CaseError("the two runs expect different payloads")

    # Compare the sample files line by line, ticks apart
    with open(os.path.join(first_dir, "samples.txt")) as one, open(os.path.join(second_dir, "samples.txt")) as other:
        count = 0
        for line, line_other in zip(one, other):
            tick, rest = line.split(" ", 1)
            tick_other, rest_other = line_other.split(" ", 1)
            if int(tick, 16) + shift != int(tick_other, 16) or rest != rest_other:
                raise case.CaseError(f"sample {count} differs between the two runs")
            count += 1
        if one.readline() or other.readline():
            raise case.CaseError("the two runs have different sample counts")
    return count


def build(definition, outdir, registers):
    """Write the unstopped run into outdir and the stopped run into outdir/stopped."""
    unstopped, stopped = split(definition)
    first, summary = case.build_case(unstopped, outdir, registers)
    with open(os.path.join(outdir, "statistics.txt"), "w") as handle:
        handle.write(statistics_lines(registers))

    # Start the stopped run whole frames later, so that the stream and the plan only move in time
    frames = shift_frames(first)
    shift = frames * first.frame_period
    stopped["settings"]["counter_start"] = first.settings["counter_start"] + shift
    second = debug.DebugCase(stopped)
    second.build_plan()
    second_dir = os.path.join(outdir, "stopped")
    second.write(second_dir, registers)
    second.write_debug(second_dir, registers)
    samples = check_same_stimulus(first, second, outdir, second_dir, shift)
    print(f"  {definition['name']}: stopped run {frames} frames later, {samples} samples the same", flush=True)
    return summary

"""Second part of a case that clears ENABLE after its first part and sets it again."""

import copy
import os

import numpy as np

from . import case, debug, spec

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

    With keep_stream the channelizer streams on instead, with its frame numbers and its queue.
    The second part then checks its descriptors against a stream that lags by that queue, and
    the count of dropped samples is completed by the testbench. A second part with
    stream_restart has the channelizer drop that queue while ENABLE is clear and start its own
    stream with its own numbering, which the instance must place as after a reset.
    """
    second = copy.deepcopy(definition["after_enable"])
    second.setdefault("name", definition.get("name", "case") + "/after_enable")
    settings = dict(definition.get("settings", {}))
    settings.pop("reenable", None)

    # The clear of ENABLE, the stop around it and the pulses of the first part do not repeat
    for name in ("disable", "extra_pulse", "missing_pulse", "stop_over_disable", "keep_stream"):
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
    if first.settings["keep_stream"] and not settings.get("stream_restart"):
        low, high = held_before_clear(first)
        delay = first.settings["channel_delay"]
        settings["stream_lag"] = [delay + low, delay + spec.NUM_CARRIERS + high]
    elif not first.settings["keep_stream"]:
        settings["dropped_base"] = first.settings["dropped_base"] + first.dropped
    second["settings"] = settings
    return second, frames


def held_before_clear(first):
    """Least and most cycles for which the first part holds the sample port before the clear.

    A stop over the clear holds the port from the stop until the clear, because the port takes
    and drops every sample while ENABLE is clear, stopped or not.
    """
    low, high = first.held_cycles()
    stop = first.stop_over_disable()
    if stop is not None:
        low += debug.QUIET_CYCLES + stop["hold"]
        high += stop["limit"] + debug.WAIT_POLL_CYCLES + stop["hold"] + debug.STEP_ACCESS_CYCLES
    return low, high


def reference_frames(first):
    """Frames from the first reference to the reference after re-enable."""
    reference_delay = first.settings["reference_delay"]
    return -(-(first.part_end() + GAP_TICKS + reference_delay - first.frame_reference) // first.frame_period)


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


def check_kept_stream(first, second, stream):
    """Refuse a carried stream whose queue or dropped count the model cannot follow.

    The queue stays only while the channelizer sends a sample in every cycle, so every full frame
    must hold one sample a tick. Every sample that the first part leaves disabled must come
    before its end, because the first part counts them while the stream runs on. Every sample
    that the second part enables must come after the first marker after its reference, and so
    after every sample taken before the clear.
    """
    check_full_rate(first, stream)
    for burst in second.transmissions:
        frame = int(burst["first_symbol_tick"] - first.frame_reference) // first.frame_period
        if first.channel_rate(burst["carrier"], frame) != burst["rate"]:
            raise case.CaseError(f"burst {burst['descriptor'].tag} is not sent at the rate of the kept stream")
    check_enabled_past_end(first, stream)
    enabled_from = second.frame_reference + first.frame_period - second.settings["stream_lag"][0]
    for carrier in range(spec.NUM_CARRIERS):
        for effective, rate in second.timeplan.carriers[carrier].changes:
            if rate != 0 and effective < enabled_from:
                raise case.CaseError(f"carrier {carrier} is enabled before the first marker after the new reference")


def check_full_rate(first, stream):
    """Refuse a stream that leaves a tick of any full frame without a sample."""
    frame = (stream["tick"] - first.frame_reference) // first.frame_period
    counts = np.bincount(frame - frame[0])[:-1]
    if len(counts) == 0 or np.any(counts != first.frame_period):
        raise case.CaseError("a carried or restarted stream must send one sample a tick in every frame")


def check_enabled_past_end(first, stream):
    """Refuse samples past the first part's end on a carrier that it leaves disabled, because
    the first part counts those while the stream runs on."""
    first_end = first.stream_end()
    for carrier in range(spec.NUM_CARRIERS):
        ticks = stream["tick"][stream["carrier"] == carrier]
        late = ticks[ticks >= first_end]
        enabled = np.zeros(len(late), dtype=bool)
        for effective, rate in first.timeplan.carriers[carrier].changes:
            enabled[late >= effective] = rate != 0
        if not np.all(enabled):
            raise case.CaseError(f"carrier {carrier} streams past the end of the first part while it is disabled")


def check_restarted_stream(first, second, old, new):
    """Refuse a restart that the instance could pass while keeping the old numbering.

    Both streams send one sample a tick, so the only cycles without a beat are the gap of the
    restart. The new stream starts while ENABLE is still clear and numbers the frame of the new
    reference otherwise than the old stream would.
    """
    check_full_rate(first, old)
    check_full_rate(first, new)
    check_enabled_past_end(first, old)
    restart = second.restart_tick(new)
    if restart <= first.part_end() or second.settings["restart_gap"] < 1:
        raise case.CaseError("the channelizer must restart after the first part and with a gap")
    if new["tick"][0] + second.settings["channel_delay"] >= second.settings["counter_start"]:
        raise case.CaseError("the new stream must start before ENABLE is set again")
    kept = (first.settings["first_frame_number"] + (second.frame_reference - first.frame_reference) // first.frame_period) & 0xFFFF
    renumbered = second.settings["first_frame_number"] & 0xFFFF
    if kept == renumbered:
        raise case.CaseError("the new stream numbers its frames as the old one would")
    return ((renumbered - kept + 0x8000) & 0xFFFF) - 0x8000


def build(definition, outdir, registers):
    """Write both parts of a case that clears ENABLE and sets it again.

    Returns the first part's summary and the frames between the two references.
    """
    definition = place_pending_changes(definition)
    definition.setdefault("settings", {})["reenable"] = 1
    first = debug.new_case(definition)
    first.build_plan()
    second_folder = os.path.join(outdir, "after_enable")
    restart = definition["after_enable"].get("settings", {}).get("stream_restart")
    if restart and not first.settings["keep_stream"]:
        raise case.CaseError("a channelizer restart drops the queue of a kept stream, so it needs keep_stream")
    if not first.settings["keep_stream"]:
        summary = debug.write_case(first, outdir, registers)
        second_source, frames = second_definition(definition, first)
        second = debug.new_case(second_source)
        second.build_plan()
        debug.write_case(second, second_folder, registers)
        return summary, frames

    # The second part's count of dropped samples starts from the first part's
    if restart:
        second, old, new, frames = restarted_parts(definition, first)
        summary = debug.write_case(first, outdir, registers, old)
        second.settings["dropped_base"] = first.settings["dropped_base"] + first.dropped
        debug.write_case(second, second_folder, registers, new)
        return summary, frames
    second, stream, frames = kept_parts(definition, first)
    summary = debug.write_case(first, outdir, registers, stream)
    second.settings["dropped_base"] = first.settings["dropped_base"] + first.dropped
    debug.write_case(second, second_folder, registers, stream)
    return summary, frames


def kept_parts(definition, first):
    """The second part of a kept stream and the one stream that carries both parts' bursts."""
    second_source, frames = second_definition(definition, first)
    second = debug.new_case(second_source)
    second.build_plan()
    stream = first.build_stream(second)
    check_kept_stream(first, second, stream)
    return second, stream, frames


def restarted_parts(definition, first):
    """The second part of a restarted stream, the old stream up to the restart and the new one."""
    second_source, frames = second_definition(definition, first)
    second = debug.new_case(second_source)
    second.build_plan()
    new = second.build_stream()
    old = first.build_stream(until=second.restart_tick(new))
    offset = check_restarted_stream(first, second, old, new)
    print(f"  {definition.get('name', 'case')}: new numbering {offset:+d} frames from the kept one", flush=True)
    return second, old, new, frames

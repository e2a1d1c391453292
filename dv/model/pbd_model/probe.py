"""Registers polled while a top-level case runs."""

from . import spec

MONITOR_SOURCES = {"DETECT": 0, "COARSE": 1, "ESN0": 2, "DECODE_JOB": 3, "RESULT": 4, "REPORT": 5, "PAYLOAD": 6}
MONITOR_ENABLE = 1 << 0
SOURCE_SHIFT = 4
CARRIER_MASK_SHIFT = 4
STATUS_SHIFT = 8
STATUS_MASK_SHIFT = 12

# State readout of the LLR buffer owners: valid bit of buffer b at bit 8b of words 0 to 3
BUFFERS_OBJECT = 3
LLR_BUFFER_WORDS = 4
LLR_VALID_MASK = 0x01010101

# Cycles after the clear of ENABLE within which the cut-off bursts must be reported and the
# instance idle (the idle-decoder latency), and how long that state is watched
DISABLE_IDLE_WITHIN = spec.LATENCY_IDLE
DISABLE_WATCH = 20000

# Burst sample whose pool word completes the window notice, less the UW length term
NOTICE_SAMPLE_BASE = spec.window_lead_samples() + 2 * spec.SEARCH_SYMBOLS + spec.FILTER_TAIL_SAMPLES


def monitor_words(monitor):
    """MON_CTRL and MON_MATCH of a counting monitor (no stop, no metric)."""
    control = MONITOR_ENABLE | (MONITOR_SOURCES[monitor["source"]] << SOURCE_SHIFT)
    match = 0
    if "carrier" in monitor:
        match |= monitor["carrier"] | (0x7 << CARRIER_MASK_SHIFT)
    if "status" in monitor:
        match |= (monitor["status"] << STATUS_SHIFT) | (0xF << STATUS_MASK_SHIFT)
    return control, match


def program_monitors(program, probes):
    for number, monitor in enumerate(probes.get("monitors", [])):
        control, match = monitor_words(monitor)
        program.write("MON_MATCH", match, number)
        program.write("MON_TAG", 0, number)
        program.write("MON_CTRL", control, number)
        program.check("MON_CTRL", control, 0xFFFFFFFF, number)
        program.check("MON_MATCH", match, 0xFFFFFFFF, number)
        program.check("MON_HITS", 0, 0xFFFFFFFF, number)
    if "llr_buffers" in probes:
        program.write("DBG_READ_SELECT", BUFFERS_OBJECT)
        program.check("DBG_READ_SELECT", BUFFERS_OBJECT)


def notice_tick(times, uw_length):
    """Tick of the sample that completes the pool word of a burst's window notice."""
    last = NOTICE_SAMPLE_BASE + 2 * uw_length
    sample = 4 * (last // 4) + 3
    return times.window_start + sample * spec.sample_ticks(times.rate)


def expected_reads(case, registers):
    """Register values that every poll within a window of ticks must read, as probe lines."""
    probes = case.definition.get("probes", {})
    reads = []
    for item in probes.get("expect", []):
        mask = registers.field(item["register"], item["field"]) if "field" in item else 0xFFFFFFFF
        value = item["value"] * (mask & -mask)
        window = (case.frame_reference + item["from"], case.frame_reference + item["until"])
        reads.append((registers.address(item["register"]), mask, value, window, item["name"]))

    # After a clear of ENABLE, the cut-off bursts are reported, their pages freed and the instance idle
    disable = case.settings["disable"]
    if disable:
        start = case.disable_tick + disable.get("idle_within", DISABLE_IDLE_WITHIN)
        window = (start, case.disable_tick + disable.get("watch", DISABLE_WATCH))
        idle = registers.field("STATUS", "IDLE")
        reports = case.settings["index_base"] + len(case.expected_reports)
        reads.append((registers.address("STATUS"), idle, idle, window, "idle_after_disable"))
        reads.append((registers.address("PAGES_IN_USE"), 0xFFFFFFFF, 0, window, "pages_after_disable"))
        reads.append((registers.address("REPORT_PRODUCER"), 0xFFFFFFFF, reports, window, "reports_after_disable"))
    return [f"expect {address:x} {mask:x} {value:x} {low:x} {high:x} {name}" for address, mask, value, (low, high), name in reads]


def mismatch_line(case, registers):
    """Frame-mismatch events that the polls must count, and the tick of the first."""
    until = case.frame_start(case.definition["probes"]["mismatch"]["until_frame"])
    events = case.frame_mismatches(until) if case.settings["enable"] else []
    status = registers.field("STATUS", "FRAME_MISMATCH")
    interrupt = registers.field("IRQ", "FRAME_MISMATCH")
    first = events[0] if events else 0
    return (f"mismatch {registers.address('STATUS'):x} {status:x} {registers.address('IRQ_STATUS'):x} {interrupt:x} "
            f"{len(events)} {first:x} {until:x} frame_mismatch")


def lines(case, registers):
    """The probe file: poll period, watched window samples and the checks on polled values."""
    probes = case.definition.get("probes", {})
    text = [f"period {probes.get('period', 16)}"]
    text += expected_reads(case, registers)
    if "mismatch" in probes:
        text.append(mismatch_line(case, registers))

    # Watch the window notice sample of every accepted burst
    if "backlog" in probes:
        for entry in case.descriptors:
            if "times" in entry:
                uw_length = case.uw_lengths[entry["descriptor"].uw_index]
                text.append(f"window {entry['descriptor'].carrier} {notice_tick(entry['times'], uw_length):x}")
        backlog = probes["backlog"]
        address = registers.address("MON_HITS", backlog["monitor"])
        text.append(f"backlog {address:x} {backlog['max']} detector_backlog")
    for peak in probes.get("peaks", []):
        address = registers.address(peak["register"])
        text.append(f"peak {address:x} {peak['min']} {peak['max']} {peak['register']}")
    if "llr_buffers" in probes:
        buffers = probes["llr_buffers"]
        address = registers.address("DBG_READ_DATA", 0)
        text.append(f"ones {address:x} {LLR_BUFFER_WORDS} {LLR_VALID_MASK:x} {buffers['min']} {buffers['max']} llr_buffers")
    if "first" in probes:
        first = probes["first"]
        when = registers.address("MON_HITS", first["when_monitor"])
        then = registers.address("MON_HITS", first["monitor"])
        text.append(f"first {when:x} {first['reaches']} {then:x} {first['at_least']} {first['name']}")
    return "\n".join(text) + "\n"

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


def lines(case, registers):
    """The probe file: poll period, watched window samples and the checks on polled values."""
    probes = case.definition["probes"]
    text = [f"period {probes.get('period', 16)}"]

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

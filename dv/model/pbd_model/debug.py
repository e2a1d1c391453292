"""Debug programs of the top-level cases and the state they expect."""

import copy
import json
import math
import os

from . import case, code, plan, spec

# Debug registers of the register map: offset, count, stride
REGISTERS = {
    "DBG_CTRL": (0x0800, 1, 4),
    "DBG_STATUS": (0x0804, 1, 4),
    "DBG_EVENT_OUT": (0x0808, 1, 4),
    "DBG_STEP_COUNT": (0x080C, 1, 4),
    "DBG_PASS_COUNT": (0x0810, 1, 4),
    "DBG_GATE_STOPPED": (0x0820, 2, 4),
    "DBG_GRANULARITY": (0x0830, 3, 4),
    "MON_CTRL": (0x0900, 4, 32),
    "MON_MATCH": (0x0904, 4, 32),
    "MON_TAG": (0x0908, 4, 32),
    "MON_THRESHOLD": (0x090C, 4, 32),
    "MON_HITS": (0x0910, 4, 32),
    "DBG_READ_SELECT": (0x0A00, 1, 4),
    "DBG_READ_DATA": (0x0A20, 8, 4),
}

# Reset values and write masks, for the checks after a reset
RESET_VALUES = {name: 0 for name in REGISTERS}

CTRL_STOP = 1 << 0
CTRL_CONTINUE = 1 << 1
CTRL_STEP = 1 << 2
CTRL_EXT_STOP_ENABLE = 1 << 8
CTRL_STEP_GATE_SHIFT = 16

STATUS_STOPPED = 1 << 0
STATUS_STOP_PENDING = 1 << 1
CAUSE_MONITOR_SHIFT = 8
CAUSE_COMMAND = 1 << 12
CAUSE_EXTERNAL = 1 << 13
CAUSE_STEP = 1 << 14
CAUSE_ALL = 0x7F00

EVENT_OUT = {"monitor0": 1 << 0, "monitor1": 1 << 1, "monitor2": 1 << 2, "monitor3": 1 << 3,
             "command": 1 << 4, "external": 1 << 5, "step": 1 << 6}

EVENT_LATENCY = 5
EVENT_OUT_DELAY = 2
READ_SELECT_DELAY = 0
QUIET_CYCLES = 256

# Cycles between polls of DBG_STATUS, and an upper bound on what the testbench's checks of a stop
# and the other accesses of a program step add
WAIT_POLL_CYCLES = 16
STEP_ACCESS_CYCLES = 1024

# Steps that can sit between a stop and its continue when the model follows the sample queue,
# and steps that stop the instance in a way it cannot follow
HELD_STEPS = ("wait_stopped", "hold", "read")
UNFOLLOWED_STOPS = ("event_in", "external_stop", "single_step", "step_to_end")

# Write masks of the debug registers, and the registers a write clears instead
WRITE_MASKS = {
    "DBG_CTRL": 0x003F0107,
    "DBG_STATUS": 0x00007F00,
    "DBG_EVENT_OUT": 0x0000007F,
    "DBG_GRANULARITY": 0xFFFFFFFF,
    "MON_CTRL": 0x00001371,
    "MON_MATCH": 0x0000FF77,
    "MON_TAG": 0xFFFFFFFF,
    "MON_THRESHOLD": 0xFFFFFFFF,
    "DBG_READ_SELECT": 0x00001F07,
}
CLEARED_BY_WRITE = ("DBG_STEP_COUNT", "DBG_PASS_COUNT", "MON_HITS")
STEP_GATE_MAX = 32

# A monitor status that no source carries, so a monitor under test never hits
MATCH_NO_STATUS = 0x0000FF00

# Unmapped debug window addresses and an unmapped one outside it
UNMAPPED_DEBUG = [0x0814, 0x0A40, 0x0FFC]
UNALIGNED_DEBUG = 0x0802
UNMAPPED_OTHER = 0x0700

GATES = {
    "SAMPLE_IN": 0, "DESC_READ": 1, "REPORT_WRITE": 2, "PAYLOAD_OUT": 3, "RATE": 4, "POOL_SAMPLE": 5,
    "WINDOW": 6, "FILL": 7, "DETECT_READ": 8, "COARSE_READ": 9, "DATAPATH_READ": 10, "DETECT_RELEASE": 11,
    "DATAPATH_RELEASE": 12, "DETECT_RESULT": 13, "COARSE_INIT": 14, "COARSE_METRICS": 15,
    "DATAPATH_SYMBOL": 16, "TRACK_TIMING": 17, "TRACK_SYMBOL": 18, "DEMAP_LLR": 19, "DEMAP_ESN0": 20,
    "LLR_REQUEST": 21, "DECODE_JOB": 22, "ENGINE_JOB0": 23, "ENGINE_JOB1": 24, "HARD0": 25, "HARD1": 26,
    "RESULT0": 27, "RESULT1": 28, "OUTCOME_TIMEPLAN": 29, "OUTCOME_POOL": 30, "OUTCOME_DETECT": 31,
    "OUTCOME_DATAPATH": 32,
}
NUM_GATES = 33
GRANULARITY = {"element": 0, "burst": 1, "transaction": 2}

SOURCES = {"DETECT": 0, "COARSE": 1, "ESN0": 2, "DECODE_JOB": 3, "RESULT": 4, "REPORT": 5, "PAYLOAD": 6}
METRIC_MODES = {"none": 0, "at_least": 1, "below": 2}

OBJECTS = {"CONTEXT": 0, "CARRIER": 1, "POOL": 2, "BUFFERS": 3, "QUEUE": 4, "UNITS": 5, "ENGINE": 6}
NUM_CONTEXTS = 32

# Readout checks a program can ask for, in the bit order of its Q line
READOUT_CHECKS = ["contexts", "carriers", "pool", "buffers", "queue", "engines"]
NUM_PAGES = 128
NUM_LLR_BUFFERS = 16
NUM_PAYLOAD_BUFFERS = 8
NUM_ENGINES = 2

# Context object layout: name, low bit, width
CONTEXT_FIELDS = [
    ("valid", 0, 1),
    ("carrier", 1, 3),
    ("sequence", 4, 16),
    ("tag", 20, 16),
    ("index", 36, 32),
    ("rate", 68, 3),
    ("modulation", 71, 2),
    ("rate_index", 73, 4),
    ("start", 77, 32),
    ("end", 109, 32),
    ("zc", 141, 8),
    ("k_prime", 149, 14),
    ("e", 163, 16),
]

# Scale of the monitor metrics
ESN0_SCALE = 256
FREQUENCY_SCALE = 1 << 24
UW_METRIC_SCALE = 256


def address(registers, name, index=0):
    """Offset of a debug register, from the header where it defines one, or of any other
    register of the header."""
    if name not in REGISTERS and registers is not None and index == 0:
        return registers.address(name)
    offset, count, stride = REGISTERS[name]
    if not 0 <= index < count:
        raise IndexError(f"{name}[{index}] outside the register map")
    if registers is not None and registers.has(name):
        parameters = registers.macros[registers.prefix + registers.spelling(name)][0]
        if parameters:
            return registers.value(name, index)
        return registers.value(name) + stride * index
    return offset + stride * index


def readback(name, index, value):
    """Value a debug register reads after a write of value while the instance runs unstopped."""
    if name not in WRITE_MASKS:
        return 0
    if name == "DBG_STATUS":
        return 0
    stored = value & WRITE_MASKS[name]
    if name == "DBG_CTRL":
        gate = min((stored >> CTRL_STEP_GATE_SHIFT) & 0x3F, STEP_GATE_MAX)
        stored = (stored & CTRL_EXT_STOP_ENABLE) | (gate << CTRL_STEP_GATE_SHIFT)
    elif name == "DBG_GRANULARITY":
        fields = [(stored >> (2 * gate)) & 3 for gate in range(16)]
        stored = 0
        for gate, field in enumerate(fields):
            if 16 * index + gate < NUM_GATES and field != 3:
                stored |= field << (2 * gate)
    elif name == "MON_CTRL" and (stored >> 8) & 3 == 3:
        stored &= ~(3 << 8)
    return stored


def granularity_words(settings):
    """DBG_GRANULARITY values for a map of gate name to granularity name."""
    words = [0, 0, 0]
    for gate, value in settings.items():
        number = GATES[gate]
        words[number // 16] |= GRANULARITY[value] << (2 * (number % 16))
    return words


def pack_fields(fields, layout):
    value = 0
    mask = 0
    for name, low, width in layout:
        if name in fields:
            field_mask = (1 << width) - 1
            value |= (fields[name] & field_mask) << low
            mask |= field_mask << low
    return value, mask


def context_fields(descriptor, times, sequence, index, bits_per_symbol):
    params = code.code_params(descriptor.payload_bits, descriptor.data_symbols, bits_per_symbol)
    return {
        "valid": 1,
        "carrier": descriptor.carrier,
        "sequence": sequence,
        "tag": descriptor.tag,
        "index": index,
        "rate": times.rate,
        "modulation": descriptor.modulation,
        "rate_index": descriptor.rate_index,
        "start": descriptor.start_time & 0xFFFFFFFF,
        "end": times.end & 0xFFFFFFFF,
        "zc": params.zc,
        "k_prime": params.k_prime,
        "e": params.e,
    }


def with_base(definition, cases_dir):
    """Merge a definition onto the case it names as its base."""
    if "base" not in definition:
        return definition
    with open(os.path.join(cases_dir, definition["base"] + ".json")) as handle:
        base = with_base(json.load(handle), cases_dir)
    merged = copy.deepcopy(base)
    merged.pop("name", None)
    for key, value in definition.items():
        if key == "base":
            continue
        if key == "settings":
            merged.setdefault("settings", {}).update(value)
        elif key == "add_bursts":
            merged.setdefault("bursts", []).extend(copy.deepcopy(value))
        else:
            merged[key] = copy.deepcopy(value)
    return merged


def expand_repeats(program):
    """The program with every repeat step replaced by count copies of its steps."""
    steps = []
    for step in program:
        if step["op"] == "repeat":
            for _ in range(step["count"]):
                steps += expand_repeats(copy.deepcopy(step["steps"]))
        else:
            steps.append(step)
    return steps


class DebugCase(case.Case):
    """A case with a debug program, its expected context table and monitor hits."""

    def __init__(self, definition):
        super().__init__(definition)
        self.program = expand_repeats(definition.get("debug", []))
        self.accepted = {}
        self.rate_changes = []
        self.outcomes = []

    def expect_outcome(self, entry, burst, descriptor, outcome, detail):
        super().expect_outcome(entry, burst, descriptor, outcome, detail)
        report = self.expected_reports[-1]
        self.outcomes.append({"index": entry["index"], "descriptor": descriptor, "statuses": report["statuses"],
                              "post_tick": entry["post_tick"]})
        if outcome == "accepted":
            times, sequence = detail
            bits = spec.BITS_PER_SYMBOL[burst["modulation"]]
            self.accepted[entry["index"]] = {
                "fields": context_fields(descriptor, times, sequence, entry["index"], bits),
                "times": times,
                "burst": burst,
                "statuses": report["statuses"],
                "descriptor": descriptor,
            }
        elif outcome == "rate_change":
            self.rate_changes.append((entry["index"], descriptor.carrier, descriptor.effective_time, descriptor.rate))

    # Burst facts the program refers to

    def burst_by_tag(self, tag):
        for index, burst in self.accepted.items():
            if burst["descriptor"].tag == tag:
                return index, burst
        raise case.CaseError(f"no accepted burst with tag {tag}")

    def tick_in_burst(self, tag, fraction):
        """Tick at a fraction of a burst's span, from its first to its last symbol."""
        _, burst = self.burst_by_tag(tag)
        times = burst["times"]
        return int(times.start + fraction * (times.end - times.start)) + self.settings["channel_delay"]

    def cycle_of_tick(self, tick):
        return tick - self.settings["counter_start"]

    def monitor_hits(self, monitor):
        """Bursts that a monitor setting hits, from the model's per-burst values and margins."""
        hits = []
        if monitor["source"] == "REPORT":
            candidates = [(outcome["index"], self.accepted.get(outcome["index"], {**outcome, "burst": {}}))
                          for outcome in self.outcomes]
        else:
            candidates = sorted(self.accepted.items())
        for index, burst in candidates:
            result = self.monitor_verdict(monitor, burst)
            if result is None:
                continue
            if result == "unclear":
                raise case.CaseError(f"monitor {monitor} has no clear margin on burst {burst['descriptor'].tag}")
            if result:
                hits.append(index)
        return hits

    def monitor_verdict(self, monitor, burst):
        """True or False for one beat of this burst, None when the source sees no beat of it."""
        descriptor = burst["descriptor"]
        statuses = burst["statuses"]
        if len(statuses) != 1:
            return "unclear"
        status = statuses[0]
        source = monitor["source"]
        settings = burst["burst"]
        detected = status in (spec.STATUS["crc_pass"], spec.STATUS["crc_fail"])
        if source == "DETECT":
            if status not in (spec.STATUS["crc_pass"], spec.STATUS["crc_fail"], spec.STATUS["no_detect"]):
                return None
            beat_status = 0 if detected else 2
            low, high = (0, 0) if not detected else (1, math.inf)
            if detected and monitor.get("metric_mode", "none") != "none" and monitor["threshold"] > UW_METRIC_SCALE:
                return "unclear"
            if detected:
                # The peak is the largest lag metric, so its ratio to the window mean is at least one
                low = UW_METRIC_SCALE
        elif source == "COARSE":
            if not detected:
                return None
            beat_status = 0
            tolerance = self.settings["frequency_tolerance"]
            low = (settings["frequency"] - tolerance) * FREQUENCY_SCALE
            high = (settings["frequency"] + tolerance) * FREQUENCY_SCALE
        elif source == "ESN0":
            if not detected:
                return None
            beat_status = 0
            low, high = (value * ESN0_SCALE for value in self.esn0_bounds(settings, descriptor))
        elif source == "RESULT":
            if not detected:
                return None
            beat_status = 0 if status == spec.STATUS["crc_pass"] else 1
            if status == spec.STATUS["crc_fail"] and settings.get("hopeless"):
                low = high = self.settings["iteration_limit"]
            elif status == spec.STATUS["crc_pass"]:
                low, high = 1, settings.get("iterations_max", self.settings["iteration_limit"])
            else:
                return "unclear"
        elif source == "PAYLOAD":
            if status != spec.STATUS["crc_pass"]:
                return None
            beat_status = 0
            low = high = len(code.payload_bytes([0] * descriptor.payload_bits))
        elif source == "REPORT":
            beat_status = status
            low, high = 0, math.inf
            if monitor.get("metric_mode", "none") != "none":
                return "unclear"
        else:
            raise case.CaseError(f"source {source} has no per-burst model")
        if "carrier" in monitor and descriptor.carrier != monitor["carrier"]:
            return False
        if "tag" in monitor and descriptor.tag != monitor["tag"]:
            return False
        if "status" in monitor and beat_status != monitor["status"]:
            return False
        mode = monitor.get("metric_mode", "none")
        threshold = monitor.get("threshold", 0)
        if mode == "at_least":
            if low >= threshold:
                return True
            if high < threshold:
                return False
            return "unclear"
        if mode == "below":
            if high < threshold:
                return True
            if low >= threshold:
                return False
            return "unclear"
        return True

    # Program lines

    def monitor_lines(self, registers, number, monitor):
        control = 1 | (SOURCES[monitor["source"]] << 4) | (METRIC_MODES[monitor.get("metric_mode", "none")] << 8)
        if monitor.get("stop"):
            control |= 1 << 12
        match = 0
        if "carrier" in monitor:
            match |= (monitor["carrier"] & 7) | (7 << 4)
        if "status" in monitor:
            match |= ((monitor["status"] & 0xF) << 8) | (0xF << 12)
        tag = 0
        if "tag" in monitor:
            tag = (monitor["tag"] & 0xFFFF) | (0xFFFF << 16)
        threshold = int(monitor.get("threshold", 0)) & 0xFFFFFFFF
        return [
            f"W {address(registers, 'MON_MATCH', number):x} {match:x}",
            f"W {address(registers, 'MON_TAG', number):x} {tag:x}",
            f"W {address(registers, 'MON_THRESHOLD', number):x} {threshold:x}",
            f"W {address(registers, 'MON_CTRL', number):x} {control:x}",
            f"R {address(registers, 'MON_CTRL', number):x} {control:x} ffffffff",
        ]

    def program_lines(self, registers):
        lines = []
        monitors = {}
        selected = set()
        fixed_events = 0
        monitor_events = {}
        stop_tick = None
        steps_ended = 0
        for step in self.program:
            op = step["op"]
            if op == "at_tick":
                stop_tick = self.frame_start(step["frame"]) + step["offset"]
                lines.append(f"T {stop_tick:x}")
            elif op == "in_burst":
                stop_tick = self.tick_in_burst(step["tag"], step.get("fraction", 0.5))
                lines.append(f"T {stop_tick:x}")
            elif op == "end_of_run":
                lines.append(f"N {len(self.expected_reports):x}")
            elif op == "after_payloads":
                lines.append(f"B {step['count']:x}")
            elif op == "after_reports":
                lines.append(f"N {step['count']:x}")
            elif op == "stop":
                lines.append("S")
                if "command" in selected:
                    fixed_events += 1
            elif op == "wait_stopped":
                fallback = int(bool(step.get("pending_fallback", False)))
                lines.append(f"WS {step.get('limit', 20000):x} {self.cause_mask(step):x} {fallback:x}")
            elif op == "hold":
                lines.append(f"H {step['cycles']:x}")
            elif op == "continue":
                lines.append("C")
            elif op == "step_to_end":
                lines.append(f"PE {GATES[step['gate']]:x} {step.get('limit', 200000):x}")
                count = self.step_units(step["gate"], stop_tick)
                lines.append(f"R {address(registers, 'DBG_PASS_COUNT'):x} {count:x} ffffffff")
                steps_ended += count
                lines.append(f"SC {steps_ended:x}")
                if "step" in selected:
                    fixed_events += count
            elif op == "single_step":
                steps_ended += 1
                lines.append(f"P {GATES[step['gate']]:x} {step.get('limit', 20000):x}")
                lines.append(f"SC {steps_ended:x}")
                if "step" in selected:
                    fixed_events += 1
            elif op == "granularity":
                gates = step.get("gates", {})
                if "all" in step:
                    gates = {name: step["all"] for name in GATES}
                for number, word in enumerate(granularity_words(gates)):
                    lines.append(f"W {address(registers, 'DBG_GRANULARITY', number):x} {word:x}")
                    lines.append(f"R {address(registers, 'DBG_GRANULARITY', number):x} {word:x} ffffffff")
                if "PAYLOAD_OUT" in gates:
                    lines.append(f"G {GRANULARITY[gates['PAYLOAD_OUT']]:x}")
            elif op == "event_out":
                selected = set(step["sources"])
                value = sum(EVENT_OUT[name] for name in step["sources"])
                lines.append(f"W {address(registers, 'DBG_EVENT_OUT'):x} {value:x}")
                lines.append(f"EO {value:x}")
            elif op == "external_stop":
                value = CTRL_EXT_STOP_ENABLE if step.get("enable", True) else 0
                lines.append(f"W {address(registers, 'DBG_CTRL'):x} {value:x}")
                lines.append(f"R {address(registers, 'DBG_CTRL'):x} {value:x} ffffffff")
            elif op == "event_in":
                lines.append("I")
                if "external" in selected:
                    fixed_events += 1
            elif op == "events":
                count = fixed_events + sum(hits for number, hits in monitor_events.items()
                                           if f"monitor{number}" in selected)
                lines.append(f"E {count:x}")
            elif op == "monitor":
                number = step["number"]
                monitors[number] = step
                lines += self.monitor_lines(registers, number, step)
                plain = not {"tag", "status", "metric_mode"} & set(step)
                if step["source"] == "PAYLOAD" and "carrier" in step and plain and f"monitor{number}" in selected:
                    lines.append(f"PM {step['carrier']:x}")
            elif op == "monitor_off":
                lines.append(f"W {address(registers, 'MON_CTRL', step['number']):x} 0")
            elif op == "expect_hit":
                number = step["number"]
                hits = self.monitor_hits(monitors[number])
                if not hits:
                    raise case.CaseError(f"monitor {number} hits no burst")
                first = min(hits, key=lambda index: self.accepted[index]["times"].end)
                burst = self.accepted[first]
                lines.append(f"R {address(registers, 'MON_HITS', number):x} {step.get('hits', 1):x} ffffffff")
                lines.append(f"M {first:x} {int(step.get('unpublished', True)):x}")
                monitor_events[number] = step.get("hits", 1)
            elif op == "hits_total":
                number = step["number"]
                count = len(self.monitor_hits(monitors[number]))
                lines.append(f"R {address(registers, 'MON_HITS', number):x} {count:x} ffffffff")
                monitor_events[number] = count
            elif op == "clear_cause":
                lines.append(f"W {address(registers, 'DBG_STATUS'):x} {CAUSE_ALL:x}")
            elif op == "check_state":
                objects = step.get("objects", list(READOUT_CHECKS))
                lines.append(f"Q {sum(1 << READOUT_CHECKS.index(name) for name in objects):x}")
            elif op == "check_carrier":
                lines.append(f"QC {step['carrier']:x} {step['pending']:x} {step['rate']:x}")
            elif op == "marker_lead":
                effective = self.entry_of(step["tag"])["descriptor"].effective_time
                lead = self.settings["setup_margin"] + step["beyond_margin"]
                lines.append(f"L {effective:x} {lead:x}")
            elif op == "reference":
                for half, value in (("LO", self.frame_reference & 0xFFFFFFFF), ("HI", self.frame_reference >> 32)):
                    lines.append(f"R {registers.address('FRAME_REFERENCE_' + half):x} {value:x} ffffffff")
            elif op == "read":
                lines.append(f"R {address(registers, step['register'], step.get('index', 0)):x} "
                             f"{step['value']:x} {step.get('mask', 0xFFFFFFFF):x}")
            elif op == "write":
                lines.append(f"W {address(registers, step['register'], step.get('index', 0)):x} {step['value']:x}")
            elif op == "register_sweep":
                lines += self.sweep_lines(registers)
            elif op == "live_readout":
                if stop_tick is None:
                    raise case.CaseError("a live readout needs a tick first")
                live = self.live_bursts(stop_tick)
                if not live:
                    raise case.CaseError(f"no burst is surely in flight at tick {stop_tick:x}")
                lines.append("QL " + " ".join(f"{index:x}" for index in [len(live)] + live))
            elif op == "idle_until_reset":
                lines.append("Z")
            else:
                raise case.CaseError(f"unknown debug step {op}")
        return lines

    def held_cycles(self):
        """Least and most cycles for which the program's stops hold the sample port.

        The port is held from the stop to the continue, because every stop here comes after the
        first marker. STOPPED cannot be read before the quiet cycles have passed, and a wait ends
        within its limit and one poll.
        """
        low = high = 0
        stop_tick = None
        held = False
        for step in self.program:
            op = step["op"]
            if op in UNFOLLOWED_STOPS or (op == "monitor" and step.get("stop")):
                raise case.CaseError(f"a {op} step stops the stream where the model cannot follow its queue")
            if held and op not in HELD_STEPS + ("continue",):
                raise case.CaseError(f"the queue of a stop with a {op} step has no bound")
            if op == "at_tick":
                stop_tick = self.frame_start(step["frame"]) + step["offset"]
            elif op == "stop":
                first_marker = self.frame_start(self.settings["stream_start_frame"]) + self.settings["channel_delay"]
                if stop_tick is None or stop_tick <= first_marker + 2:
                    raise case.CaseError("a stop whose queue is followed must come after the first marker")
                held = True
            elif op == "continue" and held:
                held = False
                high += STEP_ACCESS_CYCLES
            elif op == "wait_stopped" and held:
                low += QUIET_CYCLES
                high += step.get("limit", 20000) + WAIT_POLL_CYCLES
            elif op == "hold" and held:
                low += step["cycles"]
                high += step["cycles"]
        if held:
            raise case.CaseError("a stop without a continue leaves the stream held")
        return low, high

    def part_end(self):
        """Latest tick by which the stream and the program have ended."""
        tick = self.frame_reference
        for step in self.program:
            op = step["op"]
            if op == "at_tick":
                tick = max(tick, self.frame_start(step["frame"]) + step["offset"])
            elif op == "in_burst":
                tick = max(tick, self.tick_in_burst(step["tag"], step.get("fraction", 0.5)))
            elif op in ("end_of_run", "after_reports", "after_payloads"):
                tick = max(tick, self.stream_end())
            elif op == "hold":
                tick += step["cycles"]
            elif op in ("wait_stopped", "single_step", "step_to_end"):
                tick += step.get("limit", 20000) + WAIT_POLL_CYCLES
            tick += STEP_ACCESS_CYCLES
        return max(tick, self.stream_end())

    def live_bursts(self, tick, margin=4096):
        """Accepted bursts that surely hold their context at a tick: posted well before it and ending after it."""
        live = []
        for index, burst in sorted(self.accepted.items()):
            decoded = burst["statuses"] in ([spec.STATUS["crc_pass"]], [spec.STATUS["crc_fail"]])
            posted = next(outcome["post_tick"] for outcome in self.outcomes if outcome["index"] == index)
            if decoded and posted + margin <= tick < burst["times"].end:
                live.append(index)
        return live

    def sweep_lines(self, registers):
        """A write and a read of every debug register in one run of back-to-back transfers."""
        transfers = []

        def check(name, index, value):
            where = address(registers, name, index)
            transfers.append(f"W {where:x} {value:x}")
            transfers.append(f"R {where:x} {readback(name, index, value):x} ffffffff")

        # Park every monitor on a status that never occurs before touching its controls
        for number in range(4):
            check("MON_MATCH", number, MATCH_NO_STATUS)
        check("DBG_READ_SELECT", 0, 0xFFFFFFFF)
        check("DBG_READ_SELECT", 0, OBJECTS["ENGINE"])
        for value in (0x003F0100, 0x00150000, 0):
            check("DBG_CTRL", 0, value)
        check("DBG_STATUS", 0, CAUSE_ALL)
        for value in (0xFFFFFFFF, 0x2A, 0):
            check("DBG_EVENT_OUT", 0, value)
        # Name a gate that no unit passes in this plan, because DBG_PASS_COUNT counts while running
        if any(spec.STATUS["overrun"] in report["statuses"] for report in self.expected_reports):
            raise case.CaseError("a register sweep needs a plan without datapath outcomes")
        check("DBG_CTRL", 0, GATES["OUTCOME_DATAPATH"] << CTRL_STEP_GATE_SHIFT)
        for name in ("DBG_STEP_COUNT", "DBG_PASS_COUNT"):
            check(name, 0, 0xFFFFFFFF)
        check("DBG_CTRL", 0, 0)
        for index in range(2):
            check("DBG_GATE_STOPPED", index, 0xFFFFFFFF)
        for index in range(3):
            for value in (0xAAAAAAAA, 0x1B1B1B1B, 0x55555555, 0):
                check("DBG_GRANULARITY", index, value)
        for number in range(4):
            for value in (0xFFFFFFFF, 0x00000270, 0):
                check("MON_CTRL", number, value)
            for name in ("MON_TAG", "MON_THRESHOLD"):
                for value in (0xA5A5A5A5, 0x5A5A5A5A, 0):
                    check(name, number, value)
            check("MON_HITS", number, 0xFFFFFFFF)
        for number in range(4):
            for value in (0xFFFFFFFF, 0x12345678, 0):
                check("MON_MATCH", number, value)

        # Bits that the engine object does not name read as zero, and a write changes nothing
        for index in range(8):
            where = address(registers, "DBG_READ_DATA", index)
            transfers.append(f"W {where:x} ffffffff")
            transfers.append(f"R {where:x} 0 {0xFFFF0000 if index == 0 else 0xFFFFFFFF:x}")
        check("DBG_READ_SELECT", 0, 0)

        # Unmapped and unaligned addresses in and outside the window
        for where in UNMAPPED_DEBUG + [UNALIGNED_DEBUG, UNMAPPED_OTHER]:
            transfers.append(f"E {where:x}")
            transfers.append(f"EW {where:x} ffffffff")
        transfers.append(f"R {registers.value('ID'):x} 5042444d ffffffff")
        return [f"BB {len(transfers):x}"] + transfers

    def step_units(self, gate, stop_tick):
        """Units that pass a step gate after the stop, where the model fixes their number."""
        if stop_tick is None:
            raise case.CaseError("single steps need a stop at a known tick first")
        if gate == "REPORT_WRITE":
            margin = 8000
            count = 0
            for outcome in self.outcomes:
                if abs(outcome["post_tick"] - stop_tick) < margin:
                    raise case.CaseError(f"descriptor {outcome['index']} is posted too near the stop")
                if outcome["post_tick"] > stop_tick:
                    count += 1
            return count
        if gate not in ("DECODE_JOB", "PAYLOAD_OUT"):
            raise case.CaseError(f"no burst count for gate {gate}")
        count = 0
        for burst in self.accepted.values():
            passes = burst["statuses"] == [spec.STATUS["crc_pass"]]
            if gate == "DECODE_JOB":
                passes |= burst["statuses"] == [spec.STATUS["crc_fail"]]
            elif len(burst["statuses"]) != 1:
                raise case.CaseError("a burst that may or may not pass has no fixed count")
            if not passes:
                continue
            if burst["times"].end <= stop_tick:
                raise case.CaseError(f"burst {burst['descriptor'].tag} may pass {gate} before the stop")
            count += 1
        return count

    def cause_mask(self, step):
        cause = 0
        for name in step.get("cause", []):
            if name == "command":
                cause |= CAUSE_COMMAND
            elif name == "external":
                cause |= CAUSE_EXTERNAL
            elif name == "step":
                cause |= CAUSE_STEP
            elif name.startswith("monitor"):
                cause |= 1 << (CAUSE_MONITOR_SHIFT + int(name[7:]))
        return cause

    def context_lines(self):
        lines = []
        for index, burst in sorted(self.accepted.items()):
            value, mask = pack_fields(burst["fields"], CONTEXT_FIELDS)
            lines.append(f"A {index:x} {value:064x} {mask:064x}")
        for index, carrier, effective, rate in self.rate_changes:
            lines.append(f"K {index:x} {carrier:x} {effective:x} {rate:x}")
        return lines

    def reset_lines(self, registers):
        """Debug registers and their reset values, read after a reset."""
        lines = []
        for name, (_, count, _) in REGISTERS.items():
            if name in ("DBG_READ_DATA",):
                continue
            for index in range(count):
                lines.append(f"R {address(registers, name, index):x} {RESET_VALUES[name]:x} ffffffff")
        return lines

    def write_debug(self, outdir, registers):
        with open(os.path.join(outdir, "debug.txt"), "w") as handle:
            handle.write("\n".join(self.program_lines(registers)) + "\n")
        with open(os.path.join(outdir, "contexts.txt"), "w") as handle:
            handle.write("\n".join(self.context_lines()) + "\n")
        with open(os.path.join(outdir, "debug_reset.txt"), "w") as handle:
            handle.write("\n".join(self.reset_lines(registers)) + "\n")
        names = {name: address(registers, name) for name in REGISTERS}
        names["EVENT_LATENCY"] = EVENT_LATENCY
        names["NUM_CONTEXTS"] = NUM_CONTEXTS
        names["NUM_PAGES"] = NUM_PAGES
        names["DATA_DELAY"] = READ_SELECT_DELAY
        names["EVENT_OUT_DELAY"] = EVENT_OUT_DELAY
        names["STOP_CAUSE_COMMAND"] = CAUSE_COMMAND
        names["STOP_CAUSE_EXTERNAL"] = CAUSE_EXTERNAL
        names["STOP_CAUSE_STEP"] = CAUSE_STEP
        with open(os.path.join(outdir, "debug_regs.txt"), "w") as handle:
            for name, value in names.items():
                handle.write(f"{name} {value:x}\n")


def new_case(definition):
    """A case of the definition, with its debug program where it has one."""
    return DebugCase(definition) if "debug" in definition else case.Case(definition)


def write_case(built, outdir, registers, stream=None):
    """Write a built case, with its program and expectations where it has a debug program."""
    summary = built.write(outdir, registers, stream)
    if isinstance(built, DebugCase):
        built.write_debug(outdir, registers)
    return summary


def build(definition, outdir, registers):
    """Write a debug case: the plain case files plus its program and expectations."""
    built = DebugCase(definition)
    built.build_plan()
    summary = write_case(built, outdir, registers)
    reset_at = built.settings["reset_at"]
    if reset_at:
        for step in built.program:
            if step["op"] in ("at_tick", "in_burst"):
                tick = (built.tick_in_burst(step["tag"], step.get("fraction", 0.5)) if step["op"] == "in_burst"
                        else built.frame_start(step["frame"]) + step["offset"])
                if built.cycle_of_tick(tick) + 20000 > reset_at:
                    raise case.CaseError("the reset comes before the stop can complete")
    return summary

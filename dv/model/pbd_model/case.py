"""Build the files of one top-level test case from its definition."""

import json
import math
import os

import numpy as np

from . import channel, code, esn0, modem, plan, pool, probe, ring, spec

DEFAULTS = {
    "seed": 1,
    "counter_start": 0x0000_0000_FFFF_0000,
    "frame_period": 32768,
    "reference_delay": 8192,
    "first_frame_number": 0,
    "channel_delay": 24,
    "setup_margin": 2048,
    "noise_rms": 40.0,
    "tail_ticks": 8192,
    "desc_base": 0x0001_0000,
    "desc_log2": 5,
    "report_base": 0x0002_0000,
    "report_log2": 6,
    "post_delay": 512,
    "check_allowance": 8192,
    "uw_lengths": [64, 32, 128, 96, 64, 48, 80, 112],
    "iteration_limit": 10,
    "latency_limit": spec.LATENCY_FULL_LOAD,
    "esn0_tolerance_db": esn0.SANITY_MARGIN_DB,
    "esn0_deviations": esn0.SANITY_DEVIATIONS,
    "frequency_tolerance": 0.004,
    "timing_tolerance": 0.5,
    "watchdog": 400000,
    "backpressure": 0,
    "axi_read_latency": 8,
    "axi_write_latency": 8,
    "axi_ready_max": 3,
    "reset_at": 0,
    "reset_length": 16,
    "statistics": 0,
    "esn0_accuracy_db": 0.0,
    "read_error_index": -1,
    "write_error_index": -1,
    "reset_trigger": False,
    "reset_on_read": 0,
    "reset_on_read_data": False,
    "busy_units": ["datapath", "engine0", "engine1"],
    "read_hold": {},
    "write_hold": {},
    "payload_hold": {},
    "max_missed": 0,
    "max_false": 0,
    "stream_only": False,
    "early_stop_disable": False,
    "apsk_ratio": {},
    "apsk_labels": {},
    "index_base": 0,
    "sequence_base": {},
    "report_count_base": [0] * 9,
    "dropped_base": 0,
    "reenable": 0,
    "stop_over_disable": False,
    "replay": 0,
    "enable": True,
    "stream_start_frame": 0,
    "stream_before_plan": False,
    "extra_pulse": [],
    "missing_pulse": -1,
    "disable": {},
    "keep_stream": False,
    "stream_lag": [],
    "stream_restart": False,
    "restart_gap": 1,
}

# Ticks between the end of a held stream and the clear of ENABLE, so that every sample sent is
# taken while the instance is still enabled
HOLD_LEAD_TICKS = 64

# Samples either side of a clear of ENABLE whose fate the specification leaves to the ingest
# pipeline, because the port and the register file reach the ingest with their own delays
CLEAR_BOUNDARY_SAMPLES = 16

# Cycles that a new enable of a carried stream keeps from every frame pulse
ENABLE_PULSE_MARGIN = 100

# Hold after STOPPED and limit of the wait for it, for a stop over the clear of ENABLE
STOP_OVER_DISABLE = {"hold": 0, "limit": 2000}


BURST_DEFAULTS = {
    "modulation": "QPSK",
    "rate_index": 0,
    "uw_index": 0,
    "pilot_length": 4,
    "pilot_pitch": 64,
    "payload_bits": 400,
    "code_rate": 0.5,
    "esn0_db": 12.0,
    "frequency": 0.0,
    "timing": 0.0,
    "phase": 0.0,
    "transmit": True,
    "codeword": True,
}

# Range in which the Es/N0 report must be accurate; outside it only one side is checked
ESN0_RANGE = (0.0, 15.0)
ESN0_FLOOR = -127.0
ESN0_ACCURACY_MIN_SYMBOLS = 1000


class CaseError(Exception):
    """A case definition whose descriptors do not get the outcome it states."""


class Case:
    def __init__(self, definition):
        self.definition = definition
        self.settings = dict(DEFAULTS)
        self.settings.update(definition.get("settings", {}))
        self.rng = np.random.default_rng(self.settings["seed"])
        settings = self.settings
        self.frame_period = settings["frame_period"]
        assert self.frame_period % 128 == 0
        self.frame_reference = settings["counter_start"] + settings["reference_delay"]
        self.uw_lengths = settings["uw_lengths"]
        self.uw = modem.uw_table(self.rng, self.uw_lengths)
        self.apsk_ratio = list(modem.APSK_RATIO_DEFAULT)
        self.apsk_labels = [modem.default_apsk_labels() for _ in range(spec.APSK_TABLES)]
        self.program_apsk_tables()
        self.timeplan = plan.TimePlan(self.frame_reference, self.frame_period, settings["setup_margin"], self.uw_lengths)
        for carrier, sequence in settings["sequence_base"].items():
            self.timeplan.sequence[int(carrier)] = sequence & 0xFFFF
        self.rate_plan = {int(carrier): sorted(entries) for carrier, entries in definition["carriers"].items()}
        self.descriptors = []
        self.expected_reports = []
        self.expected_payloads = []
        self.transmissions = []

    def program_apsk_tables(self):
        """Replace ring ratios (as gamma) and label tables of the rate indices the settings name."""
        for index, gamma in self.settings["apsk_ratio"].items():
            self.apsk_ratio[int(index)] = round(gamma * 4096)
        for index, labels in self.settings["apsk_labels"].items():
            if isinstance(labels, dict):
                labels = modem.relabel_apsk(modem.default_apsk_labels(), labels["bit_order"], labels.get("invert", 0))
            assert sorted(labels) == list(range(16)), "a label table must use every point once"
            self.apsk_labels[int(index)] = list(labels)

    def frame_start(self, frame):
        return self.frame_reference + frame * self.frame_period

    def channel_rate(self, carrier, frame):
        rate = 0
        for first_frame, new_rate in self.rate_plan.get(carrier, []):
            if first_frame <= frame:
                rate = new_rate
        return rate

    def rate_before_plan(self, carrier, frame):
        """The first planned rate of a carrier in the frames before its plan starts, else zero."""
        entries = self.rate_plan.get(carrier, [])
        if entries and frame < entries[0][0]:
            return entries[0][1]
        return 0

    def post_tick(self, entry):
        return self.frame_reference + entry.get("post", self.settings["post_delay"])

    def add_rate_changes(self):
        if self.settings["stream_only"]:
            return
        # A listed rate change that replaces a plan entry takes its ring position instead
        replaced = {
            (change["carrier"], change["frame"], change["rate"])
            for change in self.definition.get("rate_changes", [])
            if change.get("replaces_plan")
        }
        for carrier, entries in sorted(self.rate_plan.items()):
            for first_frame, rate in entries:
                if first_frame == 0:
                    first_frame = 1
                if (carrier, first_frame, rate) in replaced:
                    continue
                self.descriptors.append(
                    {
                        "kind": "rate_change",
                        "carrier": carrier,
                        "rate": rate,
                        "frame": first_frame,
                        "tag": 0x8000 + 16 * carrier + first_frame % 16,
                        "post": self.settings["post_delay"],
                        "planned": True,
                    }
                )

    def burst_descriptor(self, entry):
        entry = {**BURST_DEFAULTS, **entry}
        carrier = entry["carrier"]
        bits_per_symbol = spec.BITS_PER_SYMBOL[entry["modulation"]]
        data_symbols = entry.get("data_symbols") or code.data_symbols_for_rate(
            entry["payload_bits"], entry["code_rate"], bits_per_symbol
        )
        rate = self.channel_rate(carrier, entry["frame"])
        start_time = self.frame_start(entry["frame"]) + entry["offset_samples"] * spec.sample_ticks(max(rate, 2))
        start_time += entry.get("start_adjust", 0)
        descriptor = ring.BurstDescriptor(
            carrier=carrier,
            tag=entry["tag"],
            modulation=entry.get("modulation_code", spec.MODULATIONS[entry["modulation"]]),
            rate_index=entry["rate_index"],
            uw_index=entry["uw_index"],
            pilot_length=entry["pilot_length"],
            pilot_pitch=entry["pilot_pitch"],
            payload_bits=entry["payload_bits"],
            data_symbols=data_symbols,
            start_time=start_time,
            reserved=entry.get("reserved", 0),
        )
        return entry, descriptor

    def build_plan(self):
        self.pulse_ticks(self.frame_reference)
        self.add_rate_changes()
        for change in self.definition.get("rate_changes", []):
            self.descriptors.append({"kind": "rate_change", **change})
        for burst in self.definition.get("bursts", []):
            self.descriptors.append({"kind": "burst", **burst})
        self.descriptors.sort(key=lambda item: item.get("post", self.settings["post_delay"]))
        for index, entry in enumerate(self.descriptors):
            if entry["kind"] == "rate_change":
                descriptor = ring.RateChangeDescriptor(
                    entry["carrier"], entry["tag"], entry["rate"], self.frame_start(entry["frame"])
                )
                burst = None
            else:
                burst, descriptor = self.burst_descriptor(entry)
            post = self.post_tick(entry)
            entry["descriptor"] = descriptor
            entry["post_tick"] = post
            entry["index"] = self.settings["index_base"] + index

            # Fetching halts at a descriptor read error, so later descriptors get no report
            if 0 <= self.settings["read_error_index"] <= entry["index"]:
                continue
            earliest, latest = self.stream_time_window(post)
            outcome, detail = self.timeplan.check(descriptor, earliest, latest)
            intended = entry.get("rejected", "rate_change" if entry["kind"] == "rate_change" else "accepted")
            if outcome != intended:
                raise CaseError(f"descriptor {entry.get('tag')} is {outcome}, the case intends {intended}")
            self.expect_outcome(entry, burst, descriptor, outcome, detail)
        self.apply_write_error()
        self.apply_disable()

    def stream_time_window(self, post):
        """Earliest and latest stream time at which a descriptor posted at a tick is checked.

        A carrier without samples since enable takes the newest frame start, up to a frame behind
        the stream. A stream carried over from before a clear of ENABLE lags by the channelizer's
        queue, and its kept numbering can place that frame start before the reference.
        """
        if self.settings["stream_lag"]:
            low, high = self.settings["stream_lag"]
            earliest = post - self.frame_period - high
        else:
            low = 0
            earliest = max(self.frame_reference, post - self.frame_period - self.settings["channel_delay"])
        return earliest, post + self.settings["check_allowance"] - low

    def apply_write_error(self):
        """Reports from the failing slot on are never published, and their payloads may or may not leave."""
        first = self.settings["write_error_index"]
        if first < 0:
            return
        self.expected_reports = [report for report in self.expected_reports if report["index"] < first]
        for payload in self.expected_payloads:
            if payload["index"] >= first:
                payload["optional"] = True

    def entry_of(self, tag):
        for entry in self.descriptors:
            if entry.get("tag") == tag:
                return entry
        raise CaseError(f"no descriptor with tag {tag}")

    def disable_ticks(self):
        """Tick at which ENABLE is cleared and tick from which the channelizer sends nothing."""
        disable = self.settings["disable"]
        entry = self.entry_of(disable["tag"])
        lead = self.settings["channel_delay"] + HOLD_LEAD_TICKS
        if "after_post" in disable:
            clear = entry["post_tick"] + disable["after_post"]
            return clear, clear - lead
        times = entry.get("times")
        if times is None:
            raise CaseError(f"descriptor {disable['tag']} has no window to clear ENABLE in")
        sample = spec.sample_ticks(times.rate)
        stored = int(disable["window_fraction"] * (times.sample_end - times.window_start)) // sample
        hold = times.window_start + stored * sample
        return hold + lead, hold

    def apply_disable(self):
        """Outcome of a clear of ENABLE with the stream held.

        Every accepted burst whose stored samples are not all sent before the hold ends with
        status overrun and zero measurements, and no payload. Descriptors must be decided, and
        rate changes in force, before the clear, so that nothing else depends on it.
        """
        self.disable_tick = self.hold_tick = 0
        if not self.settings["disable"]:
            return
        self.disable_tick, self.hold_tick = self.disable_ticks()
        cut_indices = set()
        for entry in self.descriptors:
            if entry["post_tick"] + self.settings["check_allowance"] > self.disable_tick:
                raise CaseError(f"descriptor {entry.get('tag')} may be decided after ENABLE is cleared")
            if entry["kind"] == "rate_change" and self.frame_start(entry["frame"]) >= self.hold_tick:
                raise CaseError(f"rate change {entry.get('tag')} is still pending when ENABLE is cleared")
            if "times" not in entry:
                continue
            # Once the last pilot period is stored, the datapath may take it up before or after
            # the clear, so the outcome would depend on its timing
            times = entry["times"]
            cut = times.sample_end >= self.hold_tick
            if cut and pool.last_word_tick(times, entry.get("timing", 0.0)) < self.hold_tick:
                raise CaseError(f"burst {entry['tag']} has its last period stored but not its window at the clear")
            if cut != (entry.get("expect") == "overrun"):
                raise CaseError(f"burst {entry['tag']} is {'cut off' if cut else 'complete'} at the clear, against its expect")
            if cut:
                cut_indices.add(entry["index"])
        for report in self.expected_reports:
            if report["index"] in cut_indices:
                report.update({"statuses": [spec.STATUS["overrun"]], "measured": False, "zeroed": True, "payload_bytes": 0})
        self.expected_payloads = [payload for payload in self.expected_payloads if payload["index"] not in cut_indices]

    def pulse_ticks(self, until):
        """Frame pulses from the reference up to a tick, with the case's extra and missing pulse."""
        pulses = set(range(self.frame_reference, until + 1, self.frame_period))
        missing = self.settings["missing_pulse"]
        extra = self.settings["extra_pulse"]
        if missing == 0:
            raise CaseError("the reference pulse cannot be left out")
        if missing > 0:
            pulses.discard(self.frame_start(missing))
        if extra:
            tick = self.frame_start(extra[0]) + extra[1]
            if tick <= self.frame_reference:
                raise CaseError("an extra pulse must come after the reference pulse")
            pulses.add(tick)
        return sorted(pulses)

    def frame_mismatches(self, until):
        """Pulses that fall on no computed frame start T_ref + m * FRAME_PERIOD."""
        return [tick for tick in self.pulse_ticks(until) if (tick - self.frame_reference) % self.frame_period]

    def expect_outcome(self, entry, burst, descriptor, outcome, detail):
        report = {
            "index": entry["index"],
            "kind": descriptor.kind,
            "carrier": descriptor.carrier,
            "tag": descriptor.tag,
            "sequence": -1,
            "payload_bytes": 0,
            "statuses": [spec.STATUS[outcome]] if outcome != "accepted" else [],
            "measured": False,
        }
        if outcome == "accepted":
            times, sequence = detail
            entry["times"] = times
            report["sequence"] = sequence
            status = entry.get("expect", "crc_pass")
            report["statuses"] = [spec.STATUS[name] for name in status.split("|")]
            if burst["transmit"]:
                self.transmit(burst, descriptor, times, report)
        self.expected_reports.append(report)

    def transmit(self, burst, descriptor, times, report):
        modulation = burst["modulation"]
        bits_per_symbol = spec.BITS_PER_SYMBOL[modulation]
        params = code.code_params(descriptor.payload_bits, descriptor.data_symbols, bits_per_symbol)
        payload = self.rng.integers(0, 2, descriptor.payload_bits)
        _, _, bits = code.encode_payload(payload, params)

        # Send random bits in place of the codeword, so that no decode can converge
        if not burst["codeword"]:
            bits = self.rng.integers(0, 2, len(bits)).astype(np.asarray(bits).dtype)
        data = modem.map_bits(
            bits, modulation, self.apsk_ratio[descriptor.rate_index], self.apsk_labels[descriptor.rate_index]
        )
        uw = modem.uw_points(self.uw[descriptor.uw_index])
        symbols = modem.assemble(uw, data, descriptor.pilot_pitch, descriptor.pilot_length)
        assert len(symbols) == times.total_symbols
        sample = spec.sample_ticks(times.rate)
        first_symbol = descriptor.start_time + burst["timing"] * sample
        last_symbol = first_symbol + (times.total_symbols - 1) * 2 * sample
        self.transmissions.append(
            {
                "carrier": descriptor.carrier,
                "rate": times.rate,
                "symbols": symbols,
                "first_symbol_tick": first_symbol,
                "amplitude": self.settings["noise_rms"] * 10 ** (burst["esn0_db"] / 20),
                "frequency": burst["frequency"],
                "phase": burst["phase"],
                "payload": payload,
                "descriptor": descriptor,
                "modulation": modulation,
            }
        )
        self.check_accuracy_burst(burst, descriptor)
        tolerance = self.settings
        report.update(
            {
                "measured": True,
                "esn0": self.esn0_bounds(burst, descriptor),
                "esn0_unconverged": self.esn0_bounds(burst, descriptor, times.total_symbols - descriptor.data_symbols, "QPSK"),
                "esn0_true": burst["esn0_db"],
                "frequency": (burst["frequency"] - tolerance["frequency_tolerance"], burst["frequency"] + tolerance["frequency_tolerance"]),
                "timing": (burst["timing"] - tolerance["timing_tolerance"], burst["timing"] + tolerance["timing_tolerance"]),
                "last_symbol_tick": descriptor.start_time + (math.ceil(burst["timing"]) + 2 * (times.total_symbols - 1)) * sample,
                "end_tick": times.end,
                "latency_limit": burst.get("latency_limit", self.settings["latency_limit"]),
                "iterations": burst.get("iterations", 0),
            }
        )
        if spec.STATUS["crc_pass"] in report["statuses"]:
            report["payload_bytes"] = len(code.payload_bytes(payload))
            self.expected_payloads.append(
                {
                    "carrier": descriptor.carrier,
                    "tag": descriptor.tag,
                    "sequence": report["sequence"],
                    "index": report["index"],
                    "data": code.payload_bytes(payload),
                    "optional": len(report["statuses"]) > 1 or bool(self.settings["statistics"]),
                }
            )

    def check_accuracy_burst(self, burst, descriptor):
        """Refuse a burst that an accuracy case sends outside the range of the accuracy target."""
        if not self.settings["esn0_accuracy_db"]:
            return
        if descriptor.data_symbols < ESN0_ACCURACY_MIN_SYMBOLS:
            raise CaseError(f"burst {descriptor.tag} has {descriptor.data_symbols} data symbols, too few for the accuracy target")
        if not ESN0_RANGE[0] <= burst["esn0_db"] <= ESN0_RANGE[1]:
            raise CaseError(f"burst {descriptor.tag} at {burst['esn0_db']} dB lies outside the range of the accuracy target")

    def esn0_bounds(self, burst, descriptor, symbols=None, modulation=None):
        """Report bounds in dB, widened by the estimate's spread and clamped to the range of the accuracy target.

        The spread is that of an estimate over the data symbols, or over the given symbols of the
        given modulation.
        """
        esn0_db = burst["esn0_db"]
        tolerance = esn0.sanity_tolerance_db(
            symbols or descriptor.data_symbols,
            esn0_db,
            modulation or burst["modulation"],
            self.apsk_ratio[descriptor.rate_index],
            self.settings["esn0_tolerance_db"],
            self.settings["esn0_deviations"],
        )
        low = min(esn0_db, ESN0_RANGE[1]) - tolerance if esn0_db >= ESN0_RANGE[0] else ESN0_FLOOR
        return low, max(esn0_db, ESN0_RANGE[0]) + tolerance

    def part_end(self):
        """Latest tick by which this part has done everything it plays."""
        return self.stream_end()

    def held_cycles(self):
        """Least and most cycles for which the part holds the sample port, none without stops."""
        return 0, 0

    def stop_over_disable(self):
        """Hold and wait limit of the stop over the clear of ENABLE, or None without one."""
        setting = self.settings["stop_over_disable"]
        if not setting:
            return None
        return {**STOP_OVER_DISABLE, **(setting if isinstance(setting, dict) else {})}

    def stream_end(self):
        ends = [self.frame_start(1)]
        for entry in self.descriptors:
            if entry["kind"] == "rate_change" and "descriptor" in entry and not entry.get("pending_at_end"):
                ends.append(self.frame_start(entry["frame"]))
        for burst in self.transmissions:
            sample = spec.sample_ticks(burst["rate"])
            last = burst["first_symbol_tick"] + 2 * sample * (len(burst["symbols"]) - 1)
            ends.append(int(math.ceil(last)) + (spec.window_tail_samples() + 2 * channel.PULSE_HALF_SPAN) * sample)
        return max(ends) + self.settings["tail_ticks"]

    def build_stream(self, later=None, until=None):
        """Every carrier's samples with markers, merged in tick order.

        With a later part, the stream runs on at this part's rates to the end of that part and
        carries its bursts too. With until, it runs on to that tick and carries only its own.
        """
        end = self.stream_end()
        transmissions = list(self.transmissions)
        if later is not None:
            end = max(end, later.stream_end())
            transmissions += later.transmissions
        if until is not None:
            end = max(end, until)
        frames = -(-(end - self.frame_reference) // self.frame_period)
        columns = {"tick": [], "carrier": [], "tuser": [], "i": [], "q": []}
        first_frame = self.settings["stream_start_frame"]
        if self.settings["disable"]:
            end = min(end, self.hold_tick)
        for carrier in sorted(self.rate_plan):
            ticks, users = [], []
            for frame in range(first_frame, frames):
                rate = self.channel_rate(carrier, frame)
                if frame == first_frame and rate == 0:
                    rate = self.channel_rate(carrier, frame + 1)
                if rate == 0 and self.settings["stream_before_plan"]:
                    rate = self.rate_before_plan(carrier, frame)
                if rate == 0:
                    continue
                count = self.frame_period >> rate
                frame_ticks = self.frame_start(frame) + (np.arange(count, dtype=np.int64) << rate)
                user = np.zeros(count, dtype=np.int64)
                number = (self.settings["first_frame_number"] + frame) & 0xFFFF
                user[0] = 1 | (number << 1)
                ticks.append(frame_ticks)
                users.append(user)
            ticks = np.concatenate(ticks)
            users = np.concatenate(users)
            keep = ticks < end
            ticks, users = ticks[keep], users[keep]
            signal = channel.awgn(self.rng, len(ticks), self.settings["noise_rms"])
            for burst in transmissions:
                if burst["carrier"] == carrier:
                    self.add_burst(signal, ticks, burst)
            real, imag = channel.quantize(signal)
            columns["tick"].append(ticks)
            columns["carrier"].append(np.full(len(ticks), carrier))
            columns["tuser"].append(users)
            columns["i"].append(real)
            columns["q"].append(imag)
        if not columns["tick"]:
            return {name: np.zeros(0, dtype=np.int64) for name in columns}
        merged = {name: np.concatenate(parts) for name, parts in columns.items()}
        order = np.lexsort((merged["carrier"], merged["tick"]))
        return {name: values[order] for name, values in merged.items()}

    def add_burst(self, signal, ticks, burst):
        sample = spec.sample_ticks(burst["rate"])
        span = (channel.PULSE_HALF_SPAN + 2) * 2 * sample
        last = burst["first_symbol_tick"] + 2 * sample * (len(burst["symbols"]) - 1)
        inside = np.nonzero((ticks >= burst["first_symbol_tick"] - span) & (ticks <= last + span))[0]
        assert np.all(np.diff(ticks[inside]) == sample), "burst pulse crosses a rate change"
        first = (burst["first_symbol_tick"] - ticks[inside[0]]) / sample
        shaped = channel.shape(burst["symbols"], first, len(inside))
        signal[inside] += channel.impair(shaped, first, burst["amplitude"], burst["frequency"], burst["phase"])

    def register_program(self, registers):
        settings = self.settings
        program = registers.program()
        program.check("ID", 0x5042444D)
        program.error(0x07FC)
        program.write("CONTROL", 0)
        program.write("FRAME_PERIOD", self.frame_period)
        program.write("SETUP_MARGIN", settings["setup_margin"])
        program.write("DESC_BASE_LO", settings["desc_base"] & 0xFFFFFFFF)
        program.write("DESC_BASE_HI", settings["desc_base"] >> 32)
        program.write("DESC_SIZE_LOG2", settings["desc_log2"])
        program.write("REPORT_BASE_LO", settings["report_base"] & 0xFFFFFFFF)
        program.write("REPORT_BASE_HI", settings["report_base"] >> 32)
        program.write("REPORT_SIZE_LOG2", settings["report_log2"])
        program.write("ITERATION_LIMIT", settings["iteration_limit"])
        for entry, values in enumerate(self.uw):
            program.write("UW_LENGTH", len(values), entry)
            for word, value in enumerate(modem.uw_words(values)):
                program.write("UW_SYMBOLS", value, *registers.uw_word_index(entry, word))
        for table in range(spec.APSK_TABLES):
            program.write("APSK_RATIO", self.apsk_ratio[table], table)
            labels = modem.labels_word(self.apsk_labels[table])
            program.write("APSK_LABELS_LO", labels & 0xFFFFFFFF, table)
            program.write("APSK_LABELS_HI", labels >> 32, table)
        program.check("DESC_SIZE_LOG2", settings["desc_log2"])
        program.check("UW_LENGTH", len(self.uw[-1]), 0xFF, spec.UW_ENTRIES - 1)
        program.write("IRQ_ENABLE", 0xF)
        control = registers.field("CONTROL", "ENABLE") if settings["enable"] else 0
        if settings["early_stop_disable"]:
            control |= registers.field("CONTROL", "EARLY_STOP_DISABLE")
        program.write("CONTROL", control)
        if "probes" in self.definition:
            probe.program_monitors(program, self.definition["probes"])
        return program

    def final_program(self, registers, stream):
        """Register checks after the last report: counters, reference and error bits."""
        program = registers.program()

        # Clearing ENABLE after a write error may drop the reference, which the map leaves open
        reference = self.frame_reference if self.settings["enable"] and not self.settings["disable"] else 0
        if self.settings["write_error_index"] < 0:
            program.check("FRAME_REFERENCE_LO", reference & 0xFFFFFFFF)
            program.check("FRAME_REFERENCE_HI", reference >> 32)
        idle = registers.field("STATUS", "IDLE")
        errors = 0
        for name in ("DESC_READ_ERROR", "REPORT_WRITE_ERROR", "FRAME_MISMATCH"):
            errors |= registers.field("STATUS", name)
        status = idle
        if self.settings["read_error_index"] >= 0:
            status |= registers.field("STATUS", "DESC_READ_ERROR")
        if self.settings["write_error_index"] >= 0:
            status |= registers.field("STATUS", "REPORT_WRITE_ERROR")
        # The enabled carriers of a stream that runs on keep samples in the ingest, so IDLE stays low
        program.check("STATUS", status, errors if self.settings["keep_stream"] else idle | errors)
        program.check("PAGES_IN_USE", 0)
        exact = all(len(report["statuses"]) == 1 for report in self.expected_reports)
        count_base = self.settings["report_count_base"]
        if self.settings["write_error_index"] < 0:
            program.check("REPORTS_DISCARDED", 0)
        if exact and not self.settings["statistics"] and self.settings["write_error_index"] < 0:
            for status in range(9):
                count = sum(report["statuses"] == [status] for report in self.expected_reports)
                program.check("REPORT_COUNT", count_base[status] + count, 0xFFFFFFFF, status)
        self.dropped = self.dropped_samples(stream)

        # Samples of a carried or restarted stream are dropped while ENABLE is clear, from a cycle
        # that only the testbench knows, so the testbench completes that count
        if not (self.settings["stream_lag"] or self.settings["stream_restart"]):
            program.check("SAMPLES_DROPPED", self.settings["dropped_base"] + self.dropped)
        return program

    def restart_tick(self, stream):
        """Tick from which a restarted channelizer drops its old queue, so that exactly the gap's
        cycles pass without a beat before the first sample of its new stream."""
        return int(stream["tick"][0]) + self.settings["channel_delay"] - self.settings["restart_gap"]

    def dropped_samples(self, stream):
        """Samples of carriers that the accepted rate schedule leaves disabled at their tick."""
        dropped = 0
        for carrier in range(spec.NUM_CARRIERS):
            ticks = stream["tick"][stream["carrier"] == carrier]
            state = self.timeplan.carriers[carrier]
            enabled = np.zeros(len(ticks), dtype=bool)
            for effective, rate in state.changes:
                enabled[ticks >= effective] = rate != 0
            dropped += int(np.count_nonzero(~enabled))
        return dropped

    def has_probes(self):
        return "probes" in self.definition or bool(self.settings["disable"])

    def hold_index(self, hold):
        """Ring index of the descriptor that a hold names by its tag."""
        if "tag" not in hold:
            return 0
        for entry in self.descriptors:
            if entry.get("tag") == hold["tag"]:
                return entry["index"]
        raise CaseError(f"no descriptor with tag {hold['tag']} to hold")

    def hold_config(self, registers):
        """Link holds, the in-flight reset trigger and the readouts the testbench polls."""
        settings = self.settings
        read_hold = settings["read_hold"]
        write_hold = settings["write_hold"]
        payload_hold = settings["payload_hold"]
        unit_shift = (registers.field("STATUS", "UNIT_IDLE") & -registers.field("STATUS", "UNIT_IDLE")).bit_length() - 1
        busy = sum(1 << (unit_shift + spec.UNITS.index(name)) for name in settings["busy_units"])
        until_full = bool(payload_hold.get("until_full"))
        from_enable = bool(payload_hold.get("from_enable"))
        if (until_full or from_enable) and settings["backpressure"]:
            raise CaseError("a payload hold from enable needs no random back-pressure")
        if from_enable and (until_full or payload_hold.get("cycles", 0) < 1):
            raise CaseError("a payload hold from enable lasts a number of cycles")
        if payload_hold and not (until_full or from_enable) and payload_hold.get("beats", 1) < 1:
            raise CaseError("a packet is held after at least one beat")
        read_index = self.hold_index(read_hold)
        write_index = self.hold_index(write_hold)
        return {
            "reset_trigger": int(bool(settings["reset_trigger"])),
            "busy_units": busy,
            "read_hold_address": settings["desc_base"] + 32 * (read_index % (1 << settings["desc_log2"])) + 16,
            "read_hold_cycles": read_hold.get("cycles", 0),
            "write_hold_index": write_index,
            "write_hold_cycles": write_hold.get("cycles", 0),
            "payload_hold_packet": 0 if until_full or from_enable else payload_hold.get("packet", 0),
            "payload_hold_beats": payload_hold.get("beats", 1),
            "payload_hold_cycles": 0 if until_full else payload_hold.get("cycles", 0),
            "payload_hold_full": int(until_full),
            "payload_hold_enable": int(from_enable),
            "payload_hold_limit": payload_hold.get("limit", 0),
            "payload_buffers": spec.PAYLOAD_BUFFERS,
            "readout_select": registers.address("DBG_READ_SELECT"),
            "readout_data": registers.address("DBG_READ_DATA", 0),
            "readout_buffers": spec.READOUT_OBJECTS["BUFFERS"],
            "readout_queue": spec.READOUT_OBJECTS["QUEUE"],
            "readout_queue_mask": spec.READOUT_QUEUE_COUNT_MASK,
            "readout_payload_word": spec.READOUT_PAYLOAD_VALID_BIT // 32,
            "readout_payload_mask": 0x01010101,
        }

    def write(self, outdir, registers, stream=None):
        """Write the case's files, with the stream of the whole run where one part carries it on."""
        os.makedirs(outdir, exist_ok=True)
        settings = self.settings
        if stream is None:
            stream = self.build_stream()

        # A part that takes the stream over plays on from the earlier part's file
        if not settings["stream_lag"]:
            with open(os.path.join(outdir, "samples.txt"), "w") as handle:
                for tick, carrier, user, real, imag in zip(
                    stream["tick"], stream["carrier"], stream["tuser"], stream["i"], stream["q"]
                ):
                    value = ((int(imag) & 0xFFF) << 12) | (int(real) & 0xFFF)
                    handle.write(f"{int(tick):x} {int(carrier)} {int(user):x} {value:06x}\n")
        with open(os.path.join(outdir, "descriptors.txt"), "w") as handle:
            for entry in self.descriptors:
                blob = entry["descriptor"].pack()
                handle.write(f"{entry['index']} {entry['post_tick']:x} {blob[:16][::-1].hex()} {blob[16:][::-1].hex()}\n")
        with open(os.path.join(outdir, "expect.txt"), "w") as handle:
            for report in self.expected_reports:
                mask = sum(1 << status for status in report["statuses"])
                line = [
                    "R",
                    report["index"],
                    report["kind"],
                    f"{mask:x}",
                    report["carrier"],
                    report["tag"],
                    report["sequence"],
                    report["payload_bytes"],
                    int(report["measured"]),
                ]
                if report["measured"]:
                    esn0 = [round(value * 256) for value in report["esn0"]]
                    frequency = [round(value * (1 << 24)) for value in report["frequency"]]
                    timing = [math.floor(report["timing"][0] * 256), math.ceil(report["timing"][1] * 256)]
                    line += esn0 + frequency + timing
                    line += [f"{report['last_symbol_tick']:x}", f"{report['end_tick']:x}", report["latency_limit"]]
                    line += [report["iterations"]]
                    line += [round(value * 256) for value in report["esn0_unconverged"]]
                elif report.get("zeroed"):
                    line.append(1)
                handle.write(" ".join(str(item) for item in line) + "\n")

                # Give the channel's Es/N0 of every burst that the accuracy statistic takes
                if settings["esn0_accuracy_db"] and report["measured"]:
                    handle.write(f"E {report['index']} {round(report['esn0_true'] * 256)}\n")
            for payload in self.expected_payloads:
                data = payload["data"]
                handle.write(f"P {payload['carrier']} {payload['tag']} {payload['sequence']} {int(payload['optional'])} {len(data)} {data.hex() or '-'}\n")
        with open(os.path.join(outdir, "apb.txt"), "w") as handle:
            handle.write(self.register_program(registers).text())
        with open(os.path.join(outdir, "final.txt"), "w") as handle:
            handle.write(self.final_program(registers, stream).text())
        with open(os.path.join(outdir, "regmap.txt"), "w") as handle:
            handle.write(registers.tb_names())
        if self.has_probes():
            with open(os.path.join(outdir, "probe.txt"), "w") as handle:
                handle.write(probe.lines(self, registers))
        lag = settings["stream_lag"]
        restart = settings["stream_restart"]
        if restart:
            lag = [settings["channel_delay"], settings["channel_delay"] + spec.NUM_CARRIERS]
        stop = self.stop_over_disable() or STOP_OVER_DISABLE
        with open(os.path.join(outdir, "config.txt"), "w") as handle:
            values = {
                "counter_start": settings["counter_start"],
                "frame_reference": self.frame_reference,
                "frame_period": self.frame_period,
                "channel_delay": settings["channel_delay"],
                "desc_base": settings["desc_base"],
                "desc_log2": settings["desc_log2"],
                "report_base": settings["report_base"],
                "report_log2": settings["report_log2"],
                "descriptors": len(self.descriptors),
                "reports": len(self.expected_reports),
                "payloads": len(self.expected_payloads),
                "samples": len(stream["tick"]),
                "watchdog": settings["watchdog"],
                "backpressure": settings["backpressure"],
                "axi_read_latency": settings["axi_read_latency"],
                "axi_write_latency": settings["axi_write_latency"],
                "axi_ready_max": settings["axi_ready_max"],
                "reset_at": settings["reset_at"],
                "reset_length": settings["reset_length"],
                "reset_on_read": settings["reset_on_read"],
                "reset_on_read_data": int(bool(settings["reset_on_read_data"])),
                "statistics": settings["statistics"],
                "esn0_accuracy": round(settings["esn0_accuracy_db"] * 256),
                "read_error_index": settings["read_error_index"] + 1,
                "write_error_index": settings["write_error_index"] + 1,
                **self.hold_config(registers),
                "irq_expected": (1 if self.expected_reports else 0)
                | (2 if settings["read_error_index"] >= 0 else 0)
                | (4 if settings["write_error_index"] >= 0 else 0),
                "max_missed": settings["max_missed"],
                "max_false": settings["max_false"],
                "seed": settings["seed"],
                "iterations_expected": settings["iteration_limit"] if settings["early_stop_disable"] else 0,
                "reenable": settings["reenable"],
                "stop_over_disable": int(bool(settings["stop_over_disable"])),
                "stop_hold": stop["hold"],
                "stop_limit": stop["limit"],
                "replay": settings["replay"],
                "report_start": settings["index_base"],
                "probes": int(self.has_probes()),
                "disable_tick": self.disable_tick,
                "stream_runs_on": int(bool(settings["keep_stream"])),
                "stream_until": self.stream_end() if settings["keep_stream"] else 0,
                "stream_carried": int(bool(settings["stream_lag"])),
                "stream_restarted": int(bool(restart)),
                "restart_tick": self.restart_tick(stream) if restart else 0,
                "stream_lag_low": lag[0] if lag else 0,
                "stream_lag_high": lag[1] if lag else 0,
                "enabled_samples": len(stream["tick"]) - self.dropped if lag else 0,
                "dropped_base": settings["dropped_base"],
                "clear_boundary": CLEAR_BOUNDARY_SAMPLES,
                "enable_margin": ENABLE_PULSE_MARGIN,
                "pulse_extra": self.frame_start(settings["extra_pulse"][0]) + settings["extra_pulse"][1] if settings["extra_pulse"] else 0,
                "pulse_missing": self.frame_start(settings["missing_pulse"]) if settings["missing_pulse"] > 0 else 0,
                "apb_wait_states": spec.APB_WAIT_STATES,
                "apb_debug_wait_states": spec.APB_DEBUG_WAIT_STATES,
                "apb_debug_low": spec.DEBUG_WINDOW[0],
                "apb_debug_high": spec.DEBUG_WINDOW[1],
            }
            for name, value in values.items():
                handle.write(f"{name} {value:x}\n" if isinstance(value, int) else f"{name} {value}\n")
        summary = {
            "name": self.definition.get("name"),
            "descriptors": len(self.descriptors),
            "reports": len(self.expected_reports),
            "payloads": len(self.expected_payloads),
            "samples": len(stream["tick"]),
            "last_tick": int(stream["tick"][-1]) if len(stream["tick"]) else 0,
        }
        with open(os.path.join(outdir, "summary.json"), "w") as handle:
            json.dump(summary, handle, indent=1)
        return summary


def build(definition, outdir, registers):
    return build_case(definition, outdir, registers)[1]


def build_case(definition, outdir, registers):
    """Build and write one case, returning the built case with its summary."""
    case = Case(definition)
    case.build_plan()
    return case, case.write(outdir, registers)

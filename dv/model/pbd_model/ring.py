"""Descriptor and report records."""

import struct
from dataclasses import dataclass

from . import spec


@dataclass
class BurstDescriptor:
    carrier: int
    tag: int
    modulation: int
    rate_index: int
    uw_index: int
    pilot_length: int
    pilot_pitch: int
    payload_bits: int
    data_symbols: int
    start_time: int
    kind: int = spec.DESC_BURST
    reserved: int = 0

    def pack(self):
        head = struct.pack(
            "<BBHBBBBHHHH",
            self.kind,
            self.carrier,
            self.tag,
            self.modulation,
            self.rate_index,
            self.uw_index,
            self.pilot_length,
            self.pilot_pitch,
            self.payload_bits,
            self.data_symbols,
            self.reserved,
        )
        return head + struct.pack("<QQ", self.start_time & (2**64 - 1), 0)


@dataclass
class RateChangeDescriptor:
    carrier: int
    tag: int
    rate: int
    effective_time: int
    kind: int = spec.DESC_RATE_CHANGE

    def pack(self):
        head = struct.pack("<BBHB", self.kind, self.carrier, self.tag, self.rate)
        return head + bytes(11) + struct.pack("<QQ", self.effective_time, 0)


@dataclass
class Report:
    kind: int
    status: int
    carrier: int
    iterations: int
    tag: int
    sequence: int
    descriptor_index: int
    esn0_q8: int
    uw_metric_q8: int
    frequency: int
    timing: int
    latency: int
    payload_bytes: int
    reserved: int

    @classmethod
    def unpack(cls, data):
        fields = struct.unpack("<BBBBHHIhHiiIHH", data)
        return cls(*fields)


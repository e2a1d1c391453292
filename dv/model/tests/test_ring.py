import struct

from pbd_model import ring


def test_burst_descriptor_layout():
    blob = ring.BurstDescriptor(5, 0xBEEF, 2, 7, 3, 4, 100, 1896, 2000, 0x0123456789ABCDEF).pack()
    assert len(blob) == 32
    assert blob[0] == 1 and blob[1] == 5 and blob[2:4] == b"\xef\xbe"
    assert list(blob[4:8]) == [2, 7, 3, 4]
    assert struct.unpack("<HHHH", blob[8:16]) == (100, 1896, 2000, 0)
    assert struct.unpack("<QQ", blob[16:]) == (0x0123456789ABCDEF, 0)


def test_rate_change_layout():
    blob = ring.RateChangeDescriptor(2, 7, 5, 1 << 40).pack()
    assert list(blob[:5]) == [2, 2, 7, 0, 5] and blob[5:16] == bytes(11)
    assert struct.unpack("<Q", blob[16:24])[0] == 1 << 40


def test_report_unpack():
    raw = struct.pack("<BBBBHHIhHiiIHH", 1, 0, 3, 4, 0x1234, 9, 77, -256, 3000, -5, 300, 1200, 50, 0)
    report = ring.Report.unpack(raw)
    assert (report.carrier, report.tag, report.sequence, report.esn0_q8, report.timing) == (3, 0x1234, 9, -256, 300)


import pytest

from pbd_model import regmap

HEADER = """
#ifndef PBD_REGS_H
#define PBD_REGS_H
#include <stdint.h>
#define PBD_STATUS          0x0004u
#define PBD_STATUS_IDLE_BIT 3u
#define PBD_UW_BASE         0x0400u
#define PBD_UW_SYMBOLS(e, w) (PBD_UW_BASE + 0x20u * (uint32_t)(e) + 4u * (w))
#define PBD_DESC_PRODUCER   0x0010u
#define PBD_DESC_CONSUMER   0x0014u
#define PBD_REPORT_PRODUCER 0x0018u
#define PBD_REPORT_CONSUMER 0x001Cu
#define PBD_IRQ_STATUS      0x0020u
#define PBD_IRQ_ENABLE      0x0024u
#define PBD_ID              0x0028u
#define PBD_MAX_LATENCY     0x002Cu
#define PBD_CTRL            0x0030u
#define PBD_CTRL_ENABLE     (1u << 0)  /* enable */
#define PBD_FRAME_PERIOD    0x0034u
#define PBD_FRAME_REF_LO    0x0038u
#define PBD_FRAME_REF_HI    0x003Cu
#define PBD_DROPPED_SAMPLES 0x0040u
#define PBD_PAGES_IN_USE    0x0044u
#define PBD_REPORTS_DISCARDED 0x0048u
#define PBD_DESC_BASE_LO    0x004Cu
#define PBD_DESC_BASE_HI    0x0050u
#define PBD_DESC_SIZE_LOG2  0x0054u
#define PBD_REPORT_BASE_LO  0x0058u
#define PBD_REPORT_BASE_HI  0x005Cu
#define PBD_REPORT_SIZE_LOG2 0x0060u
#define PBD_REPORT_COUNT(s) (0x0300u + 4u * (s))
#endif
"""


@pytest.fixture
def registers(tmp_path):
    path = tmp_path / "pbd_regs.h"
    path.write_text(HEADER)
    return regmap.RegisterMap(str(path))


def test_plain_and_indexed_offsets(registers):
    assert registers.address("CONTROL") == registers.address("CTRL") == 0x30
    assert registers.address("UW_SYMBOLS", 2, 3) == 0x400 + 0x40 + 12
    with pytest.raises(ValueError):
        registers.address("UW_SYMBOLS", 1)


def test_fields(registers):
    assert registers.field("CONTROL", "ENABLE") == 1
    assert registers.field("STATUS", "IDLE") == 8
    with pytest.raises(KeyError):
        registers.field("CTRL", "MISSING")


def test_testbench_names(registers):
    names = dict(line.split() for line in registers.tb_names().splitlines())
    assert names["DESC_CONSUMER"] == "14" and names["STATUS_IDLE"] == "8"
    assert names["REPORT_COUNT_BASE"] == "300"
    assert names["CONTROL"] == "30" and names["FRAME_REFERENCE_LO"] == "38" and names["SAMPLES_DROPPED"] == "40"


def test_missing_header_fails(tmp_path):
    with pytest.raises(FileNotFoundError):
        regmap.RegisterMap(str(tmp_path / "absent.h"))

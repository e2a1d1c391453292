"""Fixed numbers of the interface specification."""

NUM_CARRIERS = 8
RATE_K_MIN = 2
RATE_K_MAX = 7
SEARCH_SYMBOLS = 32
FILTER_HISTORY_SAMPLES = 12
FILTER_TAIL_SAMPLES = 12
UW_ENTRIES = 8
UW_MIN_SYMBOLS = 32
UW_MAX_SYMBOLS = 128
PILOT_PITCH_MAX = 256
PILOT_BLOCKS_MAX = 255
PILOT_LENGTH_MAX = 15
MIN_BURST_SYMBOLS = 128
MAX_DATA_SYMBOLS = 16383
PAYLOAD_BITS_MIN = 24
PAYLOAD_BITS_MAX = 1896
ZC_MAX = 192
CRC_BITS = 24
MAX_ITERATIONS = 10
FAR_AHEAD_TICKS = 1 << 30
APSK_TABLES = 16

MODULATIONS = {"QPSK": 0, "8PSK": 1, "16APSK": 2}
BITS_PER_SYMBOL = {"QPSK": 2, "8PSK": 3, "16APSK": 4}

DESC_BURST = 0x01
DESC_RATE_CHANGE = 0x02

STATUS = {
    "crc_pass": 0,
    "crc_fail": 1,
    "no_detect": 2,
    "over_capacity": 3,
    "overrun": 4,
    "invalid": 5,
    "late": 6,
    "overlap": 7,
    "rate_change": 8,
}

LATENCY_FULL_LOAD = 15000
LATENCY_IDLE = 4800

PAYLOAD_BUFFERS = 8

# Idle flags of STATUS.UNIT_IDLE in bit order, and the state readout objects
UNITS = ("ingest", "pool", "timeplan", "detect", "coarse", "datapath", "track", "demap", "raterec",
         "decsched", "output", "engine0", "engine1")
READOUT_OBJECTS = {"CONTEXT": 0, "CARRIER": 1, "POOL": 2, "BUFFERS": 3, "QUEUE": 4, "UNITS": 5, "ENGINE": 6}
READOUT_PAYLOAD_VALID_BIT = 128
READOUT_QUEUE_COUNT_MASK = 0x1F

APB_WAIT_STATES = 0
APB_DEBUG_WAIT_STATES = 4
DEBUG_WINDOW = (0x0800, 0x0FFF)


def sample_ticks(k):
    return 1 << k


def symbol_ticks(k):
    return 1 << (k + 1)


def window_lead_samples():
    return 2 * SEARCH_SYMBOLS + FILTER_HISTORY_SAMPLES


def window_tail_samples():
    return 2 * SEARCH_SYMBOLS + FILTER_TAIL_SAMPLES

"""Sample pool pages of bursts that keep every page they take."""

import math
from dataclasses import dataclass, field

from . import spec

POOL_PAGES = 128
TABLE_PAGES = 16
PAGE_SAMPLES = 256
WORD_SAMPLES = 4

# Samples after the last symbol's nominal sample that the datapath reads
SAMPLES_AFTER_LAST_SYMBOL = 11


@dataclass
class PageHolder:
    name: str
    times: object
    uw_length: int
    taken_up_tick: int = 0
    pages: int = 0
    failed: str = ""
    failed_tick: int = 0
    ticks: list = field(default_factory=list)


def sample_count(times):
    return 2 * times.total_symbols + spec.window_lead_samples() + spec.window_tail_samples() - 1


def page_ticks(times):
    """Tick of the sample that completes the first word of each page of a burst."""
    count = sample_count(times)
    sample = spec.sample_ticks(times.rate)
    ticks = []
    for first in range(0, count, PAGE_SAMPLES):
        last = min(first + WORD_SAMPLES - 1, count - 1)
        ticks.append(times.window_start + last * sample)
    return ticks


def notice_tick(times, uw_length):
    """Tick of the sample that completes the word of the window notice."""
    last = min(spec.window_lead_samples() + 2 * spec.SEARCH_SYMBOLS + spec.FILTER_TAIL_SAMPLES + 2 * uw_length, sample_count(times) - 1)
    last = min(WORD_SAMPLES * (last // WORD_SAMPLES) + WORD_SAMPLES - 1, sample_count(times) - 1)
    return times.window_start + last * spec.sample_ticks(times.rate)


def last_word_tick(times, timing):
    """Tick of the sample that completes the last pool word the datapath reads for a burst."""
    start_sample = spec.window_lead_samples() + math.ceil(timing)
    last = start_sample + 2 * (times.total_symbols - 1) + SAMPLES_AFTER_LAST_SYMBOL
    return times.window_start + (WORD_SAMPLES * (last // WORD_SAMPLES) + WORD_SAMPLES - 1) * spec.sample_ticks(times.rate)


def fill(holders, free=POOL_PAGES):
    """Give out pages in tick order to bursts that keep every page until they are read.

    A burst that finds no free page at its first word ends as over capacity, and one that
    finds none later, or already holds 16 pages, ends as overrun. Before its window notice
    the pool frees its pages at once, and after it they stay held, because the burst waits
    for an LLR buffer like every other holder. A holder with ``taken_up_tick`` set is read in
    one chunk once its last word is stored, so a shortage after that tick is moot. Returns
    the requests in order as (tick, holder, page, free pages after it).
    """
    requests = sorted((tick, index, page) for index, holder in enumerate(holders) for page, tick in enumerate(page_ticks(holder.times)))
    log = []
    for tick, index, page in requests:
        holder = holders[index]
        if holder.failed:
            continue
        if free == 0 or page >= TABLE_PAGES:
            holder.failed_tick = tick
            if page == 0:
                holder.failed = "over_capacity"
            elif holder.taken_up_tick and tick > holder.taken_up_tick:
                holder.failed = "moot"
            else:
                holder.failed = "overrun"
                if tick < notice_tick(holder.times, holder.uw_length):
                    free += holder.pages
                    holder.pages = 0
        else:
            free -= 1
            holder.pages += 1
            holder.ticks.append(tick)
        log.append((tick, holder.name, page, free))
    return log

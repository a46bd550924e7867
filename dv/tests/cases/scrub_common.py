# Scrub rate checks shared by the scrub tests

# The first read after ENABLE has no specified latency, so the rows reached
# soon after it are only bounded. Every rate check after it is exact.
START_SLACK = 16


def start_bounds(cycles, period):
    """Rows read in the first cycles after ENABLE took effect."""
    return max(cycles - START_SLACK, 0) // period, (cycles + START_SLACK) // period + 1


def rate(t, period, spans=(16, 40), first=30, note=""):
    """NEXT rises by exactly one row per period. A rise over whole periods
    is the same from any start cycle, but a slip of one cycle shows only
    from some, so the check runs from up to six start cycles in different
    phases of the period (slots 0 to 5), each read 2 x period + 1 apart."""
    rows = t.scrub_rows
    phases = min(period, 6)
    step = 2 * period + 1
    t.mark()
    starts = [first + phase * step for phase in range(phases)]
    for slot, at in enumerate(starts):
        t.rd_at(at, "SCRUB_ROW", keep=slot, note="phase %d%s" % (slot, note))
    done = 0
    for count in spans:
        done += count
        if count * period < phases * step:
            raise ValueError("a span of %d rows is shorter than the reads of one round" % count)
        for slot, at in enumerate(starts):
            t.rd_at(at + done * period, "SCRUB_ROW", since=slot, low=done, modulo=rows,
                    note="%d rows in %d cycles, phase %d%s" % (done, done * period, slot, note))
    return starts[-1] + done * period

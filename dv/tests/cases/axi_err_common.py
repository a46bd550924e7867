# COPY jobs of 16 KiB that meet an error response, and the runs after them
import tad_model as tm

LENGTH = 16384

# Cycles from the error response that the watchdog certainly has not reached,
# and those by which it certainly has
WATCHDOG_BEFORE = 4000
WATCHDOG_BY = 600


def read_job(t, tag):
    """A COPY from DRAM into the scratchpad, with its source and destination."""
    src = t.alloc(LENGTH)
    t.poke(src, t.garbage(LENGTH))
    dst = t.spm_alloc(LENGTH)
    return t.copy((src, 0), (dst, 1), LENGTH, tag=tag), src, dst


def write_job(t, tag):
    """A COPY that fills a scratchpad region, and a COPY of it out to DRAM."""
    load, _, spm = read_job(t, tag - 1)
    dst = t.alloc(LENGTH)
    return load, t.copy((spm, 1), (dst, 0), LENGTH, tag=tag), dst


def resume_and_check(t, spm=None, dst=None):
    """RESUME runs the failed job again in full. The scratchpad side of a
    read job is then copied out, so that its bytes are checked as well."""
    t.clear_err()
    t.clear_error_ranges()
    t.memcfg(latency=100, seed=3)
    t.resume()
    t.wait_irq()
    t.check_ring()
    if spm is not None:
        dst = t.alloc(LENGTH)
        t.run_jobs(t.copy((spm, 1), (dst, 0), LENGTH, tag=0x0E0E))
    t.expect(dst, LENGTH)


def abort_after_error(t, kind, wait):
    """CTRL 0x3 written wait cycles after the first error response, while
    bursts of the job are still owed."""
    t.wait_event("rerr" if kind == "rd" else "berr", 1, timeout=40000, note="error response")
    t.wait(wait)
    busy = 1 if kind == "rd" else 2
    t.act("MEMBUSY", busy, note="bursts still owed")
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_ABORT, note="abort")
    t.act("MEMBUSY", busy, note="still owed at the abort's response")


def watchdog_after_error(t, kind, index):
    """The rest of the job's responses are held: the failure counts from its
    error response, so the watchdog makes the engine fatal 4,096 cycles
    later and the job ends with its own cause."""
    t.wait_event("rerr" if kind == "rd" else "berr", 1, timeout=40000, note="error response")
    t.wait(WATCHDOG_BEFORE)
    state = tm.ST_BUSY | tm.ST_HALTED | tm.ST_FATAL | tm.ST_ABORTING
    t.rd("STATUS", tm.ST_BUSY | tm.ST_ABORTING, state, note="aborting, watchdog running")
    t.act("POLL", tm.CSR["STATUS"], tm.ST_FATAL, tm.ST_FATAL, WATCHDOG_BY, note="fatal")
    t.watchdog_expiry(index)
    t.wait_irq(timeout=WATCHDOG_BY)
    t.check_ring()
    t.check_alarms()
    t.rd("STATUS", tm.ST_HALTED | tm.ST_FATAL, state)

    # the fatal drain takes the held responses, and a reset of the engine alone recovers it
    t.mem_hold(note="release")
    drained = tm.ST_FATAL | tm.ST_DRAINED
    t.act("POLL", tm.CSR["STATUS"], drained, drained, 4000, note="fatal and drained")
    t.act("MEMIDLE")
    t.clear_error_ranges()
    t.reset(engine_only=True)
    t.setup()
    t.memcfg(latency=100, seed=4)
    job, _, spm = read_job(t, 0x0E0F)
    t.run_jobs(job)
    dst = t.alloc(LENGTH)
    t.run_jobs(t.copy((spm, 1), (dst, 0), LENGTH, tag=0x0E10))
    t.check_alarms()
    t.expect(dst, LENGTH)

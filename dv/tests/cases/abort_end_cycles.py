# Cycles from the last response of an aborted job to its end, the shortest
# drain, the watchdog's boundary on that response, and the end of a job in
# the fatal state
import tad_model as tm

SEED = 4910

# irq, with only the ERROR interrupt enabled, rises this many cycles after
# the last response of an abort drain, or one cycle later when that response
# belongs to the transfer whose error failed the job
END_REPORT = 4
END_REPORT_FAILED = 5

# A drain lasts at least this long, to the irq rise, from the handshake of
# the failing response and from the BVALID rise of a CTRL.ABORT write, and
# one cycle longer when the job issues a row in the cycle in which the abort
# stops the issue
DRAIN_SHORTEST = 77
DRAIN_SHORTEST_ABORT = 76
DRAIN_ISSUING = 1

# Last responses either side of the point from which they decide the end
# instead of the shortest drain
LAST_BEFORE_SHORTEST = 72
LAST_AFTER_SHORTEST = 73

# Resident GEMM aborts, counted from the descriptor beat: before the first
# row is issued, and in the middle of a tile with rows issued back to back
ABORT_BEFORE_ROWS = 60
ABORT_ISSUING = 300

# A GEMM of 32-row tiles streams A in bands of 64 beats. Beat 163 is in the
# third band, which arrives while the rows of the second are issued.
FAIL_BEAT_ISSUING = 163

# The latest last response that still lets the job end before the watchdog,
# from the handshake of the failing response (with that response's transfer
# last) and from the BVALID rise of a CTRL.ABORT write
LAST_IN_TIME = 4094
LAST_IN_TIME_ABORT = 4094

# alarm_ue rises this many cycles after the same two events when the
# watchdog expires
WATCHDOG_ALARM = 4099
WATCHDOG_ALARM_ABORT = 4098

# irq with the ERROR interrupt rises this many cycles after alarm_ue when the
# engine turns fatal during a drain, and during the wait for a descriptor
# beat. A drain that would have ended in the cycle of the expiry anyway
# reports one cycle after the alarm.
FATAL_REPORT_DRAIN = 3
FATAL_REPORT_FETCH = 7
FATAL_REPORT_AT_END = 1

# A release well after the watchdog, and a read latency that outlasts it
RELEASE_LATE = 4400
SLOW_READ = 6000


def read_job(t, tag, fail=True):
    """A COPY of one two-beat burst into the scratchpad. With fail, its first
    beat answers SLVERR and the memory holds R after it."""
    src = t.alloc(32)
    t.poke(src, t.garbage(32))
    if fail:
        t.error_range(0, "rd", tm.RESP_SLVERR, src, 16, beat=True)
        t.mem_hold(r_on_error=True, note="hold R after the error beat")
    return t.copy((src, 0), (t.spm_alloc(32), 1), 32, tag=tag)


def write_job(t, tag, fail=True):
    """A COPY out of the scratchpad. With fail, it is two bursts, the first
    answers SLVERR and the memory holds B after it. Otherwise it is one
    burst of two beats."""
    if not fail:
        return t.copy((t.spm_alloc(32), 1), (t.alloc(32), 0), 32, tag=tag)
    dst = t.alloc(1024)
    t.error_range(0, "wr", tm.RESP_SLVERR, dst, 16)
    t.mem_hold(b_on_error=True, note="hold B after the error response")
    return t.copy((t.spm_alloc(1024), 1), (dst, 0), 1024, tag=tag)


def start(t, number, note, latency=100, irq_enable=tm.IRQ_ERROR):
    if number:
        t.reset(engine_only=True)
    t.setup(irq_enable=irq_enable)
    t.act("POLL", tm.CSR["STATUS"], tm.ST_STDONE, tm.ST_STDONE, 20000, note="start-up self-test")
    t.memcfg(latency=latency, seed=number + 1)
    t.act("NOTE", number, note="round %d: %s" % (number, note))


def failing(t, number, kind):
    """A job whose first response fails, with the rest held."""
    job = read_job(t, 0x4910 + number) if kind == "rd" else write_job(t, 0x4910 + number)
    index, = t.submit(job)
    t.stamps_clear()
    t.doorbell()
    return index


def aborted(t, number):
    """A write job whose response is held from the start, aborted once its
    last beat has been sent."""
    t.mem_hold(b=True, note="hold B")
    index, = t.submit(write_job(t, 0x4910 + number, fail=False))
    t.stamps_clear()
    t.doorbell(outcomes={index: tm.CAUSE["ABORT"]})
    t.wait_event("wbeat", 1, 2, timeout=40000, note="last beat of the burst")
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_ABORT, note="abort")
    return index


def begin(t, number, kind):
    """Returns the job's index and the event its abort counts from."""
    if kind == "abort":
        return aborted(t, number), "csr_b"
    return failing(t, number, kind), "err"


def release_at(t, event, offset):
    """The held response is taken in the cycle offset + 1 after the event."""
    t.at_stamp(event, offset, timeout=40000)
    t.mem_hold(note="release")


def ended(t, timeout=1000):
    """Polls with reads only, so no CSR write moves the BVALID stamp."""
    t.act("POLL", tm.CSR["STATUS"], tm.ST_HALTED, tm.ST_HALTED, timeout, note="ended")


def fatal_end(t, index, tag, cause, alarm):
    t.rd("STATUS", tm.ST_HALTED | tm.ST_FATAL, tm.ST_HALTED | tm.ST_FATAL | tm.ST_BUSY,
         note="fatal")
    t.rd("LAST_JOB", index | tag << 16)
    t.rd("LAST_CAUSE", tm.CAUSE[cause], 0x1F)
    t.rd("ALARM", tm.ALM_UE | alarm)


def quiet(t):
    drained = tm.ST_FATAL | tm.ST_DRAINED
    t.act("POLL", tm.CSR["STATUS"], drained, drained, 4000, note="fatal and drained")
    t.act("MEMIDLE")
    t.clear_error_ranges()


def in_time(t, number, kind, last):
    """The last response comes last cycles after the failing response (or
    the abort), and the job ends with its own cause before the watchdog."""
    start(t, number, "%s, last response in time" % kind)
    _, event = begin(t, number, kind)
    release_at(t, event, last - 1)
    ended(t)
    t.gap(event, "resp", last)
    t.gap("resp", "irq", END_REPORT if kind == "abort" else END_REPORT_FAILED)
    t.wait_irq(timeout=1000)
    t.check_ring()
    t.rd("STATUS", tm.ST_HALTED, tm.ST_HALTED | tm.ST_FATAL | tm.ST_BUSY, note="not fatal")
    t.rd("ALARM", 0)
    t.act("MEMIDLE")
    t.clear_error_ranges()


def too_late(t, number, kind, last):
    """The last response comes one cycle too late: the watchdog expires in
    the cycle in which the job ends, the engine is fatal and the log holds
    WATCHDOG, and the job keeps its own cause."""
    start(t, number, "%s, last response one cycle too late" % kind)
    index, event = begin(t, number, kind)
    release_at(t, event, last - 1)
    ended(t)
    t.gap(event, "resp", last)
    t.gap("alarm_ue", "irq", FATAL_REPORT_AT_END)
    cause = {"rd": "RD_SLVERR", "wr": "WR_SLVERR", "abort": "ABORT"}[kind]
    fatal_end(t, index, 0x4910 + number, cause, tm.ALM_WATCHDOG)
    t.rd("ERR_INFO", tm.CAUSE["WATCHDOG"] | tm.ERRI_VALID | tm.ERRI_OVERFLOW, 0x31F)
    t.rd("IRQ_STATUS", tm.IRQ_ERROR | tm.IRQ_ALARM_UE | tm.IRQ_FATAL)
    quiet(t)


def watchdog(t, number, kind):
    """The held response comes long after the watchdog has expired, and the
    job ends at once."""
    start(t, number, "%s, watchdog" % kind)
    index, event = begin(t, number, kind)
    ended(t, 6000)
    t.gap(event, "alarm_ue", WATCHDOG_ALARM_ABORT if kind == "abort" else WATCHDOG_ALARM)
    t.gap("alarm_ue", "irq", FATAL_REPORT_DRAIN)
    t.watchdog_expiry(index)
    t.wait_irq(timeout=1000)
    t.check_ring()
    t.check_alarms()
    release_at(t, event, RELEASE_LATE)
    quiet(t)


def other_transfer(t, number):
    """A GEMM whose B, loaded once, fails on its last beat while the A band
    is still owed: the error record has cleared when the last response comes,
    so the job ends as an abort does."""
    start(t, number, "rd, last response of another transfer")
    case = t.gemm_case(8, t.channels, 32, tile=8, tag=0x4910 + number)
    job = case["job"]
    group = t.channels * 40
    t.error_range(0, "rd", tm.RESP_SLVERR, job.b_addr + group - 16, 16, beat=True)
    t.mem_hold(r_on_error=True, note="hold R after the error beat")
    t.submit(job)
    t.stamps_clear()
    t.doorbell()
    release_at(t, "err", 100)
    ended(t)
    t.gap("resp", "irq", END_REPORT)
    t.wait_irq(timeout=1000)
    t.check_ring()
    t.rd("STATUS", tm.ST_HALTED, tm.ST_HALTED | tm.ST_FATAL | tm.ST_BUSY, note="not fatal")
    t.act("MEMIDLE")
    t.clear_error_ranges()


def lockstep(t, number):
    """A write beat counter upset while the drain of an abort sends a burst's
    beats: the burst tracker's mismatch makes the engine fatal at once, and
    the job ends as it does on the watchdog."""
    start(t, number, "lockstep mismatch in the drain")
    t.mem_hold(w=True, note="hold W")
    tag = 0x4910 + number
    index, = t.submit(t.copy((t.spm_alloc(1024), 1), (t.alloc(1024), 0), 1024, tag=tag))
    t.stamps_clear()
    t.doorbell(outcomes={index: tm.CAUSE["ABORT"]})
    t.wait(200)
    t.act("MEMBUSY", 2, note="write burst accepted")
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_ABORT, note="abort")
    t.act("ZEROSTRB", 1, note="the fatal drain may send empty strobes")
    t.mem_hold(note="release W")
    t.wait_event("wbeat", 3, 32, timeout=4000, note="beat 4 of a 32-beat write")
    t.fault("dma_wbeat", 4)
    ended(t)
    t.gap("alarm_ue", "irq", FATAL_REPORT_DRAIN)
    fatal_end(t, index, tag, "ABORT", tm.ALM_LOCKSTEP)
    quiet(t)
    t.act("ZEROSTRB", 0, 0, 64, note="empty strobes of the drain")


def fetch(t, number):
    """An abort waits for a descriptor beat that comes after the watchdog:
    the job ends without its descriptor, later than in a drain."""
    start(t, number, "abort waiting for a descriptor beat")
    t.memcfg(latency=SLOW_READ, seed=number + 1)
    index, = t.submit(read_job(t, 0x4910 + number, fail=False))
    t.stamps_clear()
    t.act("DOORBELL", t.tail)
    t.act("WAITARID", 1, 4000)
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_ABORT, note="abort")
    ended(t, 6000)
    t.gap("csr_b", "alarm_ue", WATCHDOG_ALARM_ABORT)
    t.gap("alarm_ue", "irq", FATAL_REPORT_FETCH)
    fatal_end(t, index, 0, "ABORT", tm.ALM_WATCHDOG)
    quiet(t)


def shortest_end(t, number, kind, last):
    """The last response comes last cycles after the failing response (or
    the abort), close to the end of the shortest drain. The abort kind runs
    with a short latency, so its held response is ready in time."""
    start(t, number, "%s, last response %d cycles after" % (kind, last),
          latency=20 if kind == "abort" else 100)
    _, event = begin(t, number, kind)
    release_at(t, event, last - 1)
    ended(t)
    t.gap(event, "resp", last)
    if kind == "abort":
        end = max(DRAIN_SHORTEST_ABORT, last + END_REPORT)
    else:
        end = max(DRAIN_SHORTEST, last + END_REPORT_FAILED)
    t.gap(event, "irq", end)
    t.wait_irq(timeout=1000)
    t.check_ring()
    t.act("MEMIDLE")
    t.clear_error_ranges()


def copy_lines(t, number, planes, lines, beat):
    """A COPY into the scratchpad of 256-byte lines, read with one burst of
    16 beats each, with every burst issued before the first response. The
    given beat of the first line answers SLVERR, and the other bursts
    complete early enough that the shortest drain decides the end."""
    start(t, number, "COPY of %d x %d lines, beat %d fails" % (planes, lines, beat),
          latency=150)
    nbytes = 256 * lines * planes
    src = t.alloc(nbytes)
    t.poke(src, t.garbage(nbytes))
    t.error_range(0, "rd", tm.RESP_SLVERR, src + 16 * beat, 16, beat=True)
    t.submit(t.copy((src, 0), (t.spm_alloc(nbytes), 1), 256, lines=lines, planes=planes,
                    tag=0x4910 + number))
    t.stamps_clear()
    t.doorbell()
    ended(t)
    t.gap("err", "irq", DRAIN_SHORTEST)
    t.gap("err", "resp", 0, DRAIN_SHORTEST - END_REPORT_FAILED - 1)
    t.wait_irq(timeout=1000)
    t.check_ring()
    t.act("MEMIDLE")
    t.clear_error_ranges()


def failing_rows(t, number):
    """A GEMM whose A band fails while the rows of the band before it are
    issued, with B and C resident."""
    start(t, number, "GEMM failing while it issues rows", latency=20,
          irq_enable=tm.IRQ_ERROR | tm.IRQ_DONE)
    t.spm_next = 0
    t.stage_low = t.spm_bytes
    case = t.gemm_case(256, t.channels, 32, b_where="spm", c_where="spm", tile=32,
                       tag=0x4910 + number)
    t.run_jobs(*case["pre"])
    beat = case["job"].a_addr + 16 * FAIL_BEAT_ISSUING
    t.error_range(0, "rd", tm.RESP_SLVERR, beat, 16, beat=True)
    t.submit(case["job"])
    t.stamps_clear()
    t.doorbell()
    ended(t)
    t.gap("err", "irq", DRAIN_SHORTEST + DRAIN_ISSUING)
    t.gap("resp", "irq", END_REPORT_FAILED + 1, DRAIN_SHORTEST + DRAIN_ISSUING)
    t.counter("ROWS", 1, 255)
    t.wait_irq(timeout=1000)
    t.check_ring()
    t.act("MEMIDLE")
    t.clear_error_ranges()


def resident_abort(t, number, case, delay, issuing):
    """A resident GEMM aborted by CTRL.ABORT with no burst in flight, before
    its first row or while it issues rows."""
    start(t, number, "resident GEMM aborted %d cycles after its descriptor" % delay,
          irq_enable=tm.IRQ_ERROR | tm.IRQ_DONE)
    t.run_jobs(*case["pre"])
    index, = t.submit(case["job"])
    t.stamps_clear()
    t.doorbell(outcomes={index: tm.CAUSE["ABORT"]})
    t.wait_event("desc", 1, timeout=20000)
    t.wait(delay)
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_ABORT, note="abort")
    ended(t)
    if issuing:
        t.gap("csr_b", "irq", DRAIN_SHORTEST_ABORT + DRAIN_ISSUING)
        t.counter("ROWS", 1, 511)
    else:
        t.gap("csr_b", "irq", DRAIN_SHORTEST_ABORT)
        t.counter("ROWS", 0, 0)
    t.wait_irq(timeout=1000)
    t.check_ring()


def build(t):
    number = 0
    for kind, last in (("rd", LAST_IN_TIME), ("wr", LAST_IN_TIME),
                       ("abort", LAST_IN_TIME_ABORT)):
        in_time(t, number, kind, last)
        too_late(t, number + 1, kind, last + 1)
        watchdog(t, number + 2, kind)
        number += 3
    other_transfer(t, number)
    lockstep(t, number + 1)
    fetch(t, number + 2)
    number += 3

    # the shortest drain
    for kind in ("rd", "wr", "abort"):
        for last in (LAST_BEFORE_SHORTEST, LAST_AFTER_SHORTEST):
            shortest_end(t, number, kind, last)
            number += 1
    copy_lines(t, number, 2, 2, 4)
    copy_lines(t, number + 1, 1, 1, 15)
    failing_rows(t, number + 2)
    number += 3
    t.spm_next = 0
    t.stage_low = t.spm_bytes
    case = t.gemm_case(512, t.channels, 64, a_where="spm", b_where="spm", c_where="spm",
                       tile=128, tag=0x4930)
    resident_abort(t, number, case, ABORT_BEFORE_ROWS, issuing=False)
    resident_abort(t, number + 1, case, ABORT_ISSUING, issuing=True)
    number += 2

    # the engine alone is reset, and jobs run in full
    t.reset(engine_only=True)
    t.setup()
    t.memcfg(latency=60, seed=number)
    src = t.alloc(4096)
    t.poke(src, t.garbage(4096))
    dst = t.alloc(4096)
    spm = t.spm_alloc(4096)
    t.run_jobs(t.copy((src, 0), (spm, 1), 4096, tag=0x4920),
               t.copy((spm, 1), (dst, 0), 4096, tag=0x4921))
    t.check_alarms()
    t.expect(dst, 4096)
    t.finish()

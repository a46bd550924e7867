# CTRL.ABORT swept one cycle at a time across the end of a job and the fetch of the next
import tad_model as tm

SEED = 4810

# Offsets of the abort write from the first job's only write response. They
# run from inside its end hold, past its report, into the fetch of the
# second job, whose descriptor read is held at AR meanwhile.
OFFSETS = range(0, 44)
SETTLE = 400


def skip_over(t, branch):
    """Points the SKIPIF at index branch past every action written since."""
    code, args, op, note = t.actions[branch]
    t.actions[branch] = (code, args[:3] + [len(t.actions) - branch - 1], op, note)


def always_skip(t, note):
    t.act("SKIPIF", tm.CSR["STATUS"], 0, 0, 0, note=note)
    return len(t.actions) - 1


def ended_with_abort(t, index, tag):
    t.rd("RING_HEAD", index)
    t.rd("LAST_JOB", index | tag << 16)
    t.rd("LAST_CAUSE", tm.CAUSE["ABORT"], 0x1F)
    t.rd("ERR_INFO", tm.CAUSE["ABORT"] | tm.ERRI_VALID | index << 16, 0xFFFF031F)
    t.rd("ERR_ADDR_LO", 0)
    t.rd("IRQ_STATUS", tm.IRQ_ERROR, 0x3F)
    t.wr("IRQ_STATUS", tm.IRQ_ERROR, note="clear IRQ_STATUS")
    t.wr("ERR_INFO", tm.ERRI_VALID, note="clear error log")


def ring_drained(t, index, tag):
    t.act("WAITIRQ", 40000)
    t.act("POLL", tm.CSR["STATUS"], tm.ST_BUSY, 0, 40000, note="not busy")
    t.rd("RING_HEAD", t.tail)
    t.rd("LAST_JOB", index | tag << 16)
    t.rd("LAST_CAUSE", 0, 0x1F)
    t.rd("STATUS", 0, tm.ST_HALTED | tm.ST_FATAL)
    t.rd("ERR_INFO", 0, tm.ERRI_VALID)
    t.rd("IRQ_STATUS", tm.IRQ_DONE, 0x3F)
    t.wr("IRQ_STATUS", tm.IRQ_DONE, note="clear IRQ_STATUS")


def build(t):
    t.setup(ring_size=128)
    t.act("POLL", tm.CSR["STATUS"], tm.ST_STDONE, tm.ST_STDONE, 20000, note="start-up self-test")
    ch = t.channels
    tag = 0x4810
    for offset in OFFSETS:
        memory = dict(latency=60, seed=offset + 1)
        t.memcfg(**memory)

        # one write burst each, and an interrupt from the second only
        first = t.gemm_case(8, ch, 32, tile=8, tag=tag)
        second = t.gemm_case(8, ch, 32, tile=8, tag=tag + 1)
        one, two = t.submit(first["job"], second["job"])
        t.doorbell()
        t.wait_event("bresp", 1, timeout=20000, note="write response of the first job")
        t.memcfg(hold_ar=True, **memory)
        t.wait(offset)
        t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_ABORT, note="abort at %d" % offset)
        t.wait(SETTLE)

        # The abort either ended the first job, or the second job's fetch
        # still waits at AR. Either way the ring then runs to its end.
        halted = len(t.actions)
        t.act("SKIPIF", tm.CSR["STATUS"], tm.ST_HALTED, 0, 0, note="first job running on")
        ended_with_abort(t, one, tag)
        t.memcfg(**memory)
        t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_RESUME, note="resume")
        ring_drained(t, two, tag + 1)
        past_fetch = always_skip(t, "past the fetch branch")
        skip_over(t, halted)

        t.rd("RING_HEAD", two)
        t.rd("LAST_JOB", one | tag << 16)
        t.rd("LAST_CAUSE", 0, 0x1F)
        t.rd("STATUS", tm.ST_BUSY, tm.ST_BUSY | tm.ST_HALTED)
        t.rd("IRQ_STATUS", 0, 0x3F)
        t.memcfg(**memory)
        t.act("WAITIRQ", 40000)
        t.act("POLL", tm.CSR["STATUS"], tm.ST_BUSY, 0, 40000, note="not busy")
        second_ran = len(t.actions)
        t.act("SKIPIF", tm.CSR["STATUS"], tm.ST_HALTED, 0, 0, note="second job not aborted")
        ended_with_abort(t, two, tag + 1)
        t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_RESUME, note="resume")
        ring_drained(t, two, tag + 1)
        past_clean = always_skip(t, "past the clean end")
        skip_over(t, second_ran)
        t.rd("RING_HEAD", t.tail)
        t.rd("LAST_JOB", two | (tag + 1) << 16)
        t.rd("LAST_CAUSE", 0, 0x1F)
        t.rd("ERR_INFO", 0, tm.ERRI_VALID)
        t.rd("IRQ_STATUS", tm.IRQ_DONE, 0x3F)
        t.wr("IRQ_STATUS", tm.IRQ_DONE, note="clear IRQ_STATUS")
        skip_over(t, past_clean)
        skip_over(t, past_fetch)

        # every branch leaves both jobs run in full and nothing pending
        t.irq_status = 0
        t.rd("STATUS", 0, tm.ST_HALTED | tm.ST_FATAL | tm.ST_ABORTING)
        t.act("COVER", 0, 1, 0, note="aborts in the fetch request so far")
        t.act("COVER", 0, 7, 0, note="aborts in the finish state so far")
        t.expect(*first["expect"])
        t.expect(*second["expect"])
        tag += 2

    t.check_alarms()
    t.act("COVER", 0, 1, 1, note="abort in the fetch request state")
    t.act("COVER", 0, 7, 1, note="abort in the finish state")
    t.finish()

# Self-tests in a row after a reset, after a copy into the scratchpad and
# after a copy out of it, each timed exactly
import tad_model as tm

SEED = 2603

# Self-test length (interface, Self-test), from the CTRL.SELFTEST write to
# the rise of irq: the shorter one when the last scratchpad access of a job's
# DMA wrote data read from DRAM, the longer one otherwise
SELFTEST_CYCLES = {"large": {"in": 1132, "out": 1133}, "small": {"in": 1070, "out": 1071}}

COPY_BYTES = 4096

# The event before each group of self-tests (a reset or a copy in or out of
# the scratchpad), and how many self-tests the group runs. The last reset
# follows a copy in, so it shows that a reset gives the longer length.
GROUPS = (("reset", 2), ("in", 3), ("out", 2), ("in", 1), ("reset", 1))


def selftest(t, length, note):
    t.wr("IRQ_ENABLE", tm.IRQ_STDONE)
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_SELFTEST, note="self-test")
    t.act("STWAIT", 3 | length << 16, tm.ST_STDONE, tm.ST_STDONE, length, note=note)
    t.rd("IRQ_STATUS", tm.IRQ_STDONE)
    t.wr("IRQ_STATUS", tm.IRQ_STDONE, note="clear IRQ_STATUS")
    t.wr("IRQ_ENABLE", t.irq_enable)
    t.rd("STATUS", tm.ST_STDONE | tm.ST_STPASS, tm.ST_STDONE | tm.ST_STPASS | tm.ST_HALTED)
    t.rd("SELFTEST_FIRED", tm.FIRED_REACHED)


def start(t):
    t.setup()
    t.act("POLL", tm.CSR["STATUS"], tm.ST_STDONE, tm.ST_STDONE, 20000, note="start-up self-test")
    t.memcfg(latency=60)


def build(t):
    cycles = SELFTEST_CYCLES[t.build]
    src = t.alloc(COPY_BYTES)
    t.poke(src, t.garbage(COPY_BYTES))
    spm = t.spm_alloc(COPY_BYTES)
    dst = t.alloc(COPY_BYTES)
    jobs = {"in": t.copy((src, 0), (spm, 1), COPY_BYTES, tag=0x2630),
            "out": t.copy((spm, 1), (dst, 0), COPY_BYTES, tag=0x2631)}

    for number, (event, count) in enumerate(GROUPS):
        if event == "reset":
            if number:
                t.reset(engine_only=True)
            start(t)
        else:
            t.run_jobs(jobs[event])
        length = cycles["in" if event == "in" else "out"]
        for run in range(count):
            selftest(t, length, "self-test %d after %s" % (run + 1, event))

    t.expect(dst, COPY_BYTES)
    t.check_alarms()
    for name in ("ECC_UE", "RESIDUE", "TRANSPORT", "LOCKSTEP"):
        t.counter(name, 0, 0)
    t.finish()

# INJ_CTRL written in each cycle around the write that takes an injection
import tad_model as tm

SEED = 2511

# Each round arms a single flip, runs a GEMM that takes it, and writes a
# double flip to INJ_CTRL at an offset from the GEMM's last descriptor beat.
# A write that lands before the injection is taken replaces it, so the GEMM
# takes the double flip and fails. A write in the cycle the injection is
# taken, or after it, arms the double flip anew while the GEMM corrects the
# single one, and the next GEMM fails instead. ARM read after the first GEMM
# tells which of the two happened, and the rest of the round must agree.
#
# The windows were placed around the cycle in which each build takes the
# injection. Their first offset must replace the injection and their last
# must re-arm it, so the test fails if the injection moves out of them.
WINDOWS = {
    "large": {"spm": range(244, 269), "acc": range(537, 562)},
    "small": {"spm": range(204, 229), "acc": range(446, 471)},
}

SINGLE_BIT = 13
DOUBLE_BITS = (2, 30)
TIMEOUT = 20000


def inj_value(target, bit0, bit1=None):
    value = 1 | (2 if target == "acc" else 0) | bit0 << 8
    if bit1 is not None:
        value |= 4 | bit1 << 16
    return value


def skip_over(t, branch):
    """Points the SKIPIF at index branch past every action written since."""
    code, args, op, note = t.actions[branch]
    t.actions[branch] = (code, args[:3] + [len(t.actions) - branch - 1], op, note)


def always_skip(t, note):
    t.act("SKIPIF", tm.CSR["STATUS"], 0, 0, 0, note=note)
    return len(t.actions) - 1


def job_ended(t):
    t.act("WAITIRQ", TIMEOUT)
    t.act("POLL", tm.CSR["STATUS"], tm.ST_BUSY, 0, TIMEOUT, note="job ended")


def job_passed(t, index, tag, corrected=False):
    irq = tm.IRQ_DONE | (tm.IRQ_ALARM_CE if corrected else 0)
    alarm = tm.ALM_CE | tm.ALM_ECC_CE if corrected else 0
    t.rd("RING_HEAD", index + 1)
    t.rd("LAST_JOB", index | tag << 16)
    t.rd("LAST_CAUSE", 0, 0x1F)
    t.rd("STATUS", 0, tm.ST_HALTED | tm.ST_FATAL)
    t.rd("ERR_INFO", 0, tm.ERRI_VALID)
    t.rd("IRQ_STATUS", irq, 0x3F)
    t.rd("ALARM", alarm, 0x7F03)
    t.act("ALARMS", int(corrected), 0)
    t.wr("IRQ_STATUS", irq, note="clear IRQ_STATUS")
    t.counter("ECC_UE", 0, 0)
    if corrected:
        t.counter("ECC_CE", 1)
        t.wr("ALARM", alarm, note="clear alarms")
        t.clear_counters()


def job_failed(t, index, tag, word):
    t.act("POLL", tm.CSR["STATUS"], tm.ST_HALTED, tm.ST_HALTED, TIMEOUT, note="halted")
    t.rd("RING_HEAD", index)
    t.rd("LAST_JOB", index | tag << 16)
    t.rd("LAST_CAUSE", tm.CAUSE["ECC_UE"], 0x1F)
    t.rd("ERR_INFO", tm.CAUSE["ECC_UE"] | tm.ERRI_VALID | index << 16, 0xFFFF011F)
    t.rd("ERR_ADDR_LO", word)
    t.rd("ERR_ADDR_HI", 0, 0xFF)
    t.act("RDNZ", tm.CSR["ERR_DETAIL"], 0xFF, note="syndrome")
    t.rd("IRQ_STATUS", tm.IRQ_ERROR | tm.IRQ_ALARM_UE, 0x3F)
    t.rd("ALARM", tm.ALM_UE | tm.ALM_ECC_UE, 0x7F03)
    t.act("ALARMS", 0, 1)
    t.counter("ECC_CE", 0, 0)
    t.counter("ECC_UE", 1)
    t.wr("IRQ_STATUS", tm.IRQ_ERROR | tm.IRQ_ALARM_UE, note="clear IRQ_STATUS")
    t.wr("ERR_INFO", tm.ERRI_VALID, note="clear error log")
    t.wr("ALARM", tm.ALM_UE | tm.ALM_ECC_UE, note="clear alarms")
    t.act("ALARMS", 0, 0)
    t.clear_counters()
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_RESUME, note="resume")


def round_at(t, target, offset, jobs, word, tag, outcome):
    """outcome: 'replaced', 're-armed' or None for either."""
    single = inj_value(target, SINGLE_BIT)
    double = inj_value(target, *DOUBLE_BITS)
    t.memcfg(latency=60, seed=5)

    # Start from a disarmed, clean engine, so that a round that went wrong
    # leaves nothing behind for the next one
    t.wr("INJ_CTRL", 0)
    t.rd("INJ_CTRL", 0)
    t.wr("ALARM", 0x7F03, note="clear alarms")
    t.wr("IRQ_STATUS", 0x3F, note="clear IRQ_STATUS")
    t.wr("ERR_INFO", tm.ERRI_VALID, note="clear error log")
    t.clear_counters()
    t.wr("INJ_ADDR", word)
    t.wr("INJ_CTRL", single)
    t.rd("INJ_CTRL", single)

    first = tm.Descriptor(**jobs[0].f)
    second = tm.Descriptor(**jobs[1].f)
    first.set("tag", tag)
    second.set("tag", tag + 1)
    first.set("irq", 1)
    second.set("irq", 1)
    one, two = t.submit(first, second, irq_last=False)
    t.act("DOORBELL", one + 1)
    t.act("WRAT", offset, tm.CSR["INJ_CTRL"], double, note="%s at %d" % (target, offset))
    job_ended(t)

    # The write replaced the single flip: the first GEMM fails and runs again
    if outcome is None:
        branch = len(t.actions)
        t.act("SKIPIF", tm.CSR["INJ_CTRL"], 1, 1, 0, note="re-armed")
    else:
        t.rd("INJ_CTRL", 0 if outcome == "replaced" else 1, 1, note=outcome)
    if outcome != "re-armed":
        t.rd("INJ_CTRL", double & ~1)
        job_failed(t, one, tag, word)
        job_ended(t)
        job_passed(t, one, tag)
        t.act("DOORBELL", two + 1)
        job_ended(t)
        job_passed(t, two, tag + 1)
        t.rd("INJ_CTRL", double & ~1)
    if outcome is None:
        past = always_skip(t, "past the re-armed branch")
        skip_over(t, branch)

    # The write re-armed: the first GEMM corrects the single flip, and the
    # second takes the double one
    if outcome != "replaced":
        job_passed(t, one, tag, corrected=True)
        t.rd("INJ_CTRL", double)
        t.act("DOORBELL", two + 1)
        job_ended(t)
        t.rd("INJ_CTRL", double & ~1)
        job_failed(t, two, tag + 1, word)
        job_ended(t)
        job_passed(t, two, tag + 1)
    if outcome is None:
        skip_over(t, past)

    t.head = t.tail
    t.last_job = two | (tag + 1) << 16


def build(t):
    t.setup(ring_size=512)
    t.act("POLL", tm.CSR["STATUS"], tm.ST_STDONE, tm.ST_STDONE, 20000, note="start-up self-test")
    ch = t.channels
    tag = 0x2500

    # Scratchpad: a word of the first A slot, which one of the two tiles fills
    cases = [t.gemm_case(64, ch, 32, tile=32, tag=tag) for _ in range(2)]
    jobs = [case["job"] for case in cases]
    word = jobs[0].a_stg + 20 * 32 + 8
    assert jobs[0].a_slot == 32 * 32 and jobs[1].a_stg == jobs[0].a_stg
    targets = [("spm", jobs, cases, word)]

    # Accumulator: row 20 of channel 5, written by the first of two K passes
    cases = [t.gemm_case(32, ch, 64, tile=32, tag=tag) for _ in range(2)]
    jobs = [case["job"] for case in cases]
    targets.append(("acc", jobs, cases, 20 | 5 << 8))

    for target, jobs, cases, word in targets:
        for job in jobs:
            cause, error = t.engine.run(job)
            assert cause == 0, (target, cause)
        offsets = WINDOWS[t.build][target]
        for number, offset in enumerate(offsets):
            outcome = None
            if number == 0:
                outcome = "replaced"
            elif number == len(offsets) - 1:
                outcome = "re-armed"
            round_at(t, target, offset, jobs, word, tag, outcome)
            tag += 2
        for case in cases:
            t.expect(*case["expect"])

    t.rd("STATUS", 0, tm.ST_HALTED | tm.ST_FATAL | tm.ST_ABORTING)
    t.rd("INJ_CTRL", 0, 1)
    t.check_alarms()
    t.finish()

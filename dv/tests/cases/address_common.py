# Address-control faults during a job: the job must fail with an uncorrectable alarm
import tad_model as tm

# Causes that an address fault may end the job with
ADDRESS_CAUSES = ["ECC_UE", "RESIDUE", "TRANSPORT", "LOCKSTEP"]


def run(t, site, bit, rows_before, cycles, tag, mode="flip", reset_before_retry=False,
        fatal=False, causes=None):
    """Flips one address bit for a window of cycles (or upsets a register
    once) when ROWS reaches rows_before, then runs the job again and checks
    it in full, after a reset where the fault can leave a lockstep pair out
    of step. A fault still held when the abort starts is a mismatch during
    the abort, which makes the engine fatal, so such a test says so. A site
    that one mechanism is meant to cover names it in causes."""
    causes = causes or ADDRESS_CAUSES
    alarms = 0
    for name in causes:
        alarms |= tm.CAUSE_ALARMS[name]
    t.setup()
    t.memcfg(latency=40, bp_w=32, seed=tag & 0xFF)
    ch = t.channels

    # four K passes per tile, so every row reads and writes the accumulator
    case = t.gemm_case(256, ch, 128, a_where="spm", b_where="spm", tile=64, tag=tag)
    t.run_jobs(*case["pre"])
    t.clear_counters()
    index, = t.submit(case["job"])
    # the logged cause stays readable after the resume, so a test that names
    # one mechanism expects that cause there
    logged = causes[0] if len(causes) == 1 else "LOCKSTEP"
    t.doorbell(outcomes={index: tm.CAUSE[logged]})
    t.wait_event("counter", rows_before, tm.COUNTERS.index("ROWS"), timeout=40000,
                 note="rows issued")
    t.fault(site, bit, cycles, mode=mode)

    # the job fails; which mechanism reports it is left to the design
    t.act("WAITIRQ", 100000)
    t.act("POLL", tm.CSR["STATUS"], tm.ST_HALTED, tm.ST_HALTED, 100000, note="halted")
    t.rd("RING_HEAD", t.head)
    t.rd("LAST_JOB", t.last_job)
    t.rd_set("LAST_CAUSE", [tm.CAUSE[name] for name in causes], 0x1F)
    t.rd_set("ERR_INFO", [tm.CAUSE[name] for name in causes], 0x1F)
    t.rd("ERR_INFO", tm.ERRI_VALID | index << 16, 0xFFFF0100)
    t.rd("ALARM", tm.ALM_UE, tm.ALM_UE)
    t.act("RDNZ", tm.CSR["ALARM"], alarms, note="mechanism")
    t.act("ALARMS", 0, 1)
    t.rd("IRQ_STATUS", tm.IRQ_ERROR | tm.IRQ_ALARM_UE, tm.IRQ_ERROR | tm.IRQ_ALARM_UE | tm.IRQ_DONE)
    t.wr("IRQ_STATUS", tm.IRQ_ERROR | tm.IRQ_ALARM_UE, note="clear IRQ_STATUS")
    t.irq_status = 0
    t.rd("STATUS", tm.ST_FATAL if fatal else 0, tm.ST_FATAL)
    t.wr("ALARM", 0x7F03, note="clear alarms")
    t.alarm = 0
    t.act("ALARMS", 0, 0)
    t.clear_err()

    # the same descriptor again, checked in full
    if reset_before_retry:
        t.reset()
        t.setup()
        t.memcfg(latency=40, bp_w=32, seed=(tag + 1) & 0xFF)
        t.run_jobs(*case["pre"], case["job"])
    else:
        t.resume()
        t.wait_irq()
        t.check_ring()
    t.check_alarms()
    t.expect(*case["expect"])
    t.finish()

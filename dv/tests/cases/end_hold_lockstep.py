# A tad_cmd job state upset in the hold after a job's last write response
import tad_model as tm

SEED = 1617

# Memory latency, and cycles from the write response to the upset, whose
# abort request follows four cycles later
CASES = [(1, 0), (1, 6), (1, 11), (20, 0), (20, 6), (20, 11)]

# Cycles from the write response to a residue event that aborts the job
# before the upset one, or None for no such job
EARLIER_ABORT = None


def build(t, cases=CASES, earlier_abort=EARLIER_ABORT, bit=0):
    # a reset before each case, so one outcome does not hide the next
    for number, (latency, delay) in enumerate(cases):
        if number:
            t.reset()
        t.setup()
        t.memcfg(latency=latency, seed=number + 1)
        ch = t.channels
        case = t.gemm_case(1, ch, 64, a_where="spm", b_where="spm", tile=1, tag=0x1700 + number)
        t.run_jobs(*case["pre"])

        if earlier_abort is not None:
            index, = t.submit(tm.Descriptor(**dict(case["job"].f, tag=0x1780 + number)))
            t.doorbell(outcomes={index: tm.CAUSE["RESIDUE"]})
            t.wait_event("bresp", 1, timeout=20000, note="the job's write response")
            t.wait(earlier_abort)
            t.fault("acc_alm_residue", mode="ones", cycles=1)
            t.wait_irq()
            t.check_ring()
            t.clear_alarms()
            t.clear_err()
            t.skip_resume()

        # one output pixel leaves as the job's only write burst
        t.clear_counters()
        index, = t.submit(case["job"])
        t.act("NOTE", delay, note="latency %d, upset %d cycles after the write response"
              % (latency, delay))
        t.doorbell(outcomes={index: tm.CAUSE["LOCKSTEP"]})
        t.wait_event("bresp", 1, timeout=20000, note="the job's write response")
        if delay:
            t.wait(delay)
        t.fault("cmd_state", bit)
        t.wait_irq()
        t.check_ring()
        t.check_alarms()
        t.counter("LOCKSTEP", 1)
        t.rd("STATUS", 0, tm.ST_FATAL)
        t.clear_alarms()
        t.clear_err()

        # the same descriptor again, in full
        t.resume()
        t.wait_irq()
        t.check_ring()
        t.check_alarms()
        t.expect(*case["expect"])
    t.finish()

# One-cycle upsets of each tad_cmd job state bit while no job is open
import tad_model as tm

SEED = 2405


def build(t):
    t.setup()
    t.memcfg(latency=20, seed=11)
    ch = t.channels
    for bit in range(3):
        case = t.gemm_case(1, ch, 64, a_where="spm", b_where="spm", tile=1, tag=0x2450 + bit)
        t.run_jobs(*case["pre"])
        t.wait(100)

        # The state returns to idle in the next cycle, so the mismatch lasts
        # that cycle and the one of the registered idle flag. The alarm is
        # logged against the head, and no job ends.
        t.clear_counters()
        t.fault("cmd_state", bit)
        t.wait(50)
        t.alarm |= tm.ALM_UE | tm.ALM_LOCKSTEP
        t.irq_status |= tm.IRQ_ALARM_UE
        t.err_info = tm.CAUSE["LOCKSTEP"] | tm.ERRI_VALID | t.head << 16
        t.err = ("safety", None, None)
        t.wait_irq()
        t.check_ring()
        t.check_alarms()
        t.counter("LOCKSTEP", 1, 2)
        t.rd("STATUS", 0, tm.ST_FATAL | tm.ST_HALTED | tm.ST_BUSY)
        t.clear_alarms()
        t.clear_err()

        # the pair is in step again, so the job runs in full
        t.clear_counters()
        t.run_jobs(case["job"])
        t.check_alarms()
        t.counter("LOCKSTEP", 0, 0)
        t.expect(*case["expect"])
    t.finish()

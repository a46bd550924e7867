# One-cycle upsets of each tad_cmd job state bit during the descriptor fetch
# and check, where the job must end with LOCKSTEP and run again in full
import tad_model as tm

SEED = 2406

# Cycles after the doorbell, with the fetch's beats still owed, or after the
# descriptor's last beat at m_axi
POINTS = [("doorbell", 20), ("descriptor", 0), ("descriptor", 3)]


def build(t):
    first = True
    for bit in range(3):
        for where, delay in POINTS:
            if not first:
                t.reset()
            first = False
            t.setup()
            t.memcfg(latency=60, seed=3 + bit)
            t.wait(1000)
            case = t.gemm_case(64, t.channels, 64, tile=64, tag=0x2460 + bit)
            index, = t.submit(case["job"])
            t.act("NOTE", bit, note="bit %d, %d cycles after the %s" % (bit, delay, where))
            t.doorbell(outcomes={index: tm.CAUSE["LOCKSTEP"]})
            if where == "descriptor":
                t.wait_event("desc", 1, timeout=20000)
            if delay:
                t.wait(delay)
            t.fault("cmd_state", bit)
            t.wait_irq()
            t.check_ring()
            t.check_alarms()
            t.rd("STATUS", 0, tm.ST_FATAL)
            t.clear_alarms()
            t.clear_err()

            t.clear_counters()
            t.resume()
            t.wait_irq()
            t.check_ring()
            t.check_alarms()
            t.counter("LOCKSTEP", 0, 0)
            t.expect(*case["expect"])
    t.finish()

# A transport and a lockstep event in the same cycle of a GEMM job
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import safety_order_common  # noqa: E402
import tad_model as tm  # noqa: E402

SEED = 2615

# Cycles from the first row at stage 3 to both events. Both forced nets are
# the inputs of tad_safe, so one delay places them in one cycle.
DELAY = 500


def build(t):
    t.setup()
    t.memcfg(latency=40, bp_w=32, seed=15)
    case = t.gemm_case(256, 2 * t.channels, 128, a_where="spm", b_where="spm", tile=64,
                       tag=0x2615)
    t.run_jobs(*case["pre"])

    t.clear_counters()
    index, = t.submit(case["job"])
    t.watch_events("transport", "lockstep")
    t.fault("alm_transport", mode="ones", trigger="stage3_row", delay=DELAY)
    t.fault("st_blind_lock", mode="ones", trigger="stage3_row", delay=DELAY)
    t.doorbell(outcomes={index: tm.CAUSE["TRANSPORT"]})
    safety_order_common.run(t, case, index, "TRANSPORT", "LOCKSTEP", ["transport", "lockstep"],
                            ["alm_transport", "st_blind_lock"])

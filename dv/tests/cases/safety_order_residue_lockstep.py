# A residue and a lockstep event in the same cycle of a GEMM job
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import safety_order_common  # noqa: E402
import tad_model as tm  # noqa: E402

SEED = 2611

# Cycles from the first row at stage 3 to the forced residue alarm, well
# inside the job. The alarm reaches tad_safe one edge after it is forced, so
# the lockstep mismatch is forced one cycle later to meet it.
DELAY = 300


def pair(t, case, tag, lockstep_delay, together, last):
    t.clear_counters()
    index, = t.submit(tm.Descriptor(**dict(case["job"].f, tag=tag)))
    t.watch_events("residue", "lockstep")
    t.fault("acc_alm_residue", mode="ones", trigger="stage3_row", delay=DELAY)
    t.fault("st_blind_lock", mode="ones", trigger="stage3_row", delay=lockstep_delay)
    t.doorbell(outcomes={index: tm.CAUSE["RESIDUE"]})
    safety_order_common.run(t, case, index, "RESIDUE", "LOCKSTEP", ["residue", "lockstep"],
                            ["acc_alm_residue", "st_blind_lock"], together=together, last=last)


def build(t):
    t.setup()
    t.memcfg(latency=40, bp_w=32, seed=11)
    case = t.gemm_case(256, 2 * t.channels, 128, a_where="spm", b_where="spm", tile=64,
                       tag=0x2611)
    t.run_jobs(*case["pre"])

    # both events in one cycle, then the lockstep event a cycle after the
    # residue event, which the monitor and OVERFLOW must tell apart
    pair(t, case, 0x2611, DELAY + 1, together=True, last=False)
    pair(t, case, 0x2612, DELAY + 2, together=False, last=True)

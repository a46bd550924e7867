# An uncorrectable scratchpad error and a lockstep event in the same cycle of a job
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import safety_order_common  # noqa: E402
import tad_model as tm  # noqa: E402

SEED = 2612

# Output pixel of the first tile whose C slot word is written with two flips
PIXEL = 20


# The bad word sits in a C staging slot, so the store of the first tile
# reads it and the run after RESUME writes it afresh. No resident tensor is
# hit, so RESUME alone is the recovery of both causes.
def build(t):
    t.setup()
    t.memcfg(latency=40, bp_w=32, seed=12)
    case = t.gemm_case(192, t.channels, 64, a_where="spm", b_where="spm", tile=64, tag=0x2612)
    t.run_jobs(*case["pre"])

    job = case["job"]
    t.clear_counters()
    t.inject("spm", job.c_stg + PIXEL * job.c_pix, 4, 51)
    index, = t.submit(job)
    t.watch_events("spm_ue", "lockstep")
    t.fault("st_blind_lock", mode="ones", trigger="spm_ue")
    t.doorbell()
    safety_order_common.run(t, case, index, "ECC_UE", "LOCKSTEP", ["spm_ue", "lockstep"],
                            ["st_blind_lock"])

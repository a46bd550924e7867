# An uncorrectable scratchpad error and a transport event in the same cycle of a job
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import safety_order_common  # noqa: E402

SEED = 2613

# Output pixel of the first tile whose C slot word is written with two flips
PIXEL = 41


# As in safety_order_ecc_lockstep, the bad word sits in a C staging slot, so
# RESUME alone is the recovery of both causes.
def build(t):
    t.setup()
    t.memcfg(latency=40, bp_w=32, seed=13)
    case = t.gemm_case(192, t.channels, 64, a_where="spm", b_where="spm", tile=64, tag=0x2613)
    t.run_jobs(*case["pre"])

    job = case["job"]
    t.clear_counters()
    t.inject("spm", job.c_stg + PIXEL * job.c_pix, 9, 70)
    index, = t.submit(job)
    t.watch_events("spm_ue", "transport")
    t.fault("alm_transport", mode="ones", trigger="spm_ue")
    t.doorbell()
    safety_order_common.run(t, case, index, "ECC_UE", "TRANSPORT", ["spm_ue", "transport"],
                            ["alm_transport"])

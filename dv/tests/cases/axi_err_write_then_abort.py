# SLVERR on the first write response, then CTRL.ABORT while others are owed: the job keeps WR_SLVERR
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import axi_err_common as common  # noqa: E402
import tad_model as tm  # noqa: E402

SEED = 4102


def build(t):
    t.setup()
    load, job, dst = common.write_job(t, 0x4102)
    t.run_jobs(load)
    t.memcfg(latency=300, seed=6)
    t.error_range(0, "wr", tm.RESP_SLVERR, dst, 16)
    t.submit(job)
    t.doorbell()
    common.abort_after_error(t, "wr", 50)
    t.wait_irq()
    t.check_ring()
    common.resume_and_check(t, dst=dst)
    t.finish()

# SLVERR on the first write response, the later responses held: the watchdog makes the engine fatal
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import axi_err_common as common  # noqa: E402
import tad_model as tm  # noqa: E402

SEED = 4104


def build(t):
    t.setup()
    load, job, dst = common.write_job(t, 0x4104)
    t.run_jobs(load)
    t.memcfg(latency=100, seed=8)
    t.error_range(0, "wr", tm.RESP_SLVERR, dst, 16)
    t.mem_hold(b_on_error=True, note="hold B after the error response")
    index, = t.submit(job)
    t.doorbell()
    common.watchdog_after_error(t, "wr", index)
    t.finish()

# SLVERR on the first read beat, the rest of the read data held: the watchdog makes the engine fatal
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import axi_err_common as common  # noqa: E402
import tad_model as tm  # noqa: E402

SEED = 4103


def build(t):
    t.setup()
    t.memcfg(latency=100, seed=7)
    job, src, _ = common.read_job(t, 0x4103)
    t.error_range(0, "rd", tm.RESP_SLVERR, src, 16, beat=True)
    t.mem_hold(r_on_error=True, note="hold R after the error beat")
    index, = t.submit(job)
    t.doorbell()
    common.watchdog_after_error(t, "rd", index)
    t.finish()

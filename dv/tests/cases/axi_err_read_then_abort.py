# SLVERR on the first read beat, then CTRL.ABORT while the other bursts return: the job keeps RD_SLVERR
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import axi_err_common as common  # noqa: E402
import tad_model as tm  # noqa: E402

SEED = 4101


def build(t):
    t.setup()
    t.memcfg(latency=300, seed=5)
    job, src, spm = common.read_job(t, 0x4101)
    t.error_range(0, "rd", tm.RESP_SLVERR, src, 16, beat=True)
    t.submit(job)
    t.doorbell()
    common.abort_after_error(t, "rd", 100)
    t.wait_irq()
    t.check_ring()
    common.resume_and_check(t, spm=spm)
    t.finish()

# A double-bit ECC error on an input word and an SLVERR on a read, each in
# mid-layer of a depthwise job, and the next depthwise job after each
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from dw_common import dw_case  # noqa: E402

SEED = 3505


def again(job, tag):
    copy = tm.Descriptor(**job.f)
    copy.set("tag", tag)
    return copy


def ue_cleanup(t):
    t.check_alarms()
    t.counter("ECC_UE", 1)
    t.clear_alarms()
    t.clear_err()
    t.skip_resume()


def build(t):
    t.setup()
    t.memcfg(latency=100, bp_ar=40, bp_r=40, bp_w=32, seed=35)
    ch = t.channels

    # resident A: the word of input pixel (9, 5) holding channels 8 to 15 is
    # written with two flipped bits by the COPY that loads it
    case = dw_case(t, 16, 12, ch + 8, pad=(1, 1, 1, 1), tile=4, a_where="spm", tag=0xd500)
    job = case["job"]
    t.inject("spm", job.a_addr + 9 * job.a_line + 5 * job.a_pix + 8, 5, 61)
    t.run_jobs(*case["pre"])
    t.run_jobs(job)
    assert t.last_cause == tm.CAUSE["ECC_UE"], tm.CAUSES[t.last_cause]
    ue_cleanup(t)

    # A is loaded again, so the same layer is then right
    t.run_jobs(*[again(d, 0xd501 + n) for n, d in enumerate(case["pre"])])
    t.run_jobs(again(job, 0xd508))
    t.check_alarms()
    t.expect(*case["expect"])

    # staged A: the word at byte 8 of slot 1 is written with two flipped bits
    # when the second tile's band arrives
    case = dw_case(t, 15, 11, 2 * ch, stride=(1, 2), pad=(1, 1, 1, 1), padv=3, tile=3,
                   tag=0xd510)
    job = case["job"]
    t.inject("spm", job.a_stg + job.a_slot + 8, 17, 44)
    t.run_jobs(job)
    assert t.last_cause == tm.CAUSE["ECC_UE"], tm.CAUSES[t.last_cause]
    ue_cleanup(t)
    t.run_jobs(again(job, 0xd511))
    t.check_alarms()
    t.expect(*case["expect"])

    # SLVERR on a read of input row 9, then the next layer from the same ring
    failing = dw_case(t, 16, 12, ch + 8, pad=(1, 1, 1, 1), tile=4, tag=0xd520)
    good = dw_case(t, 14, 10, ch + 8, kernel=(5, 5), pad=(2, 2, 2, 2), padv=0x90, tile=3,
                   ofmt=tm.INT4, tag=0xd521)
    job = failing["job"]
    t.error_range(0, "rd", tm.RESP_SLVERR, job.a_addr + 9 * job.a_line + 3 * job.a_pix, 16)
    t.submit(job, good["job"])
    t.doorbell()
    t.wait_irq()
    assert t.last_cause == tm.CAUSE["RD_SLVERR"], tm.CAUSES[t.last_cause]
    t.check_ring()
    t.clear_err()
    t.skip_resume()
    t.wait_irq()
    t.check_ring()
    t.check_alarms()
    t.clear_error_ranges()
    t.expect(*good["expect"])
    t.finish()

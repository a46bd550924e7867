# A double-bit error and an SLVERR in mid-layer each end an element-wise job, and the next one runs
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from eltwise_common import eltwise_case  # noqa: E402

SEED = 4430


def pixel_addr(d, base, index):
    return base + (index // d.in_w) * d.a_line + (index % d.in_w) * d.a_pix


def fail_then_next(t, failing, following, cause):
    """The failing job and the next are rung in together; the next runs after SKIP and RESUME."""
    t.submit(failing["job"], following["job"])
    t.doorbell()
    if t.last_cause != tm.CAUSE[cause]:
        raise ValueError("the model ends job %#x with %s" % (failing["job"].tag,
                                                             tm.CAUSES[t.last_cause]))
    t.wait_irq()
    t.check_ring()
    t.check_alarms()
    t.clear_alarms()
    t.clear_err()
    t.skip_resume()
    t.wait_irq()
    t.check_ring()
    t.check_alarms()
    if t.halted:
        raise ValueError("the model rejects job %#x" % following["job"].tag)
    t.expect(*following["expect"])


def again(case, tag):
    """The same jobs under a new tag."""
    jobs = [tm.Descriptor(**d.f) for d in case["pre"] + [case["job"]]]
    for d in jobs:
        d.set("tag", tag)
    return jobs


def build(t):
    t.setup()
    ch = t.channels

    # scratchpad: a double flip in the A word of pixel 150, in the second of three tiles
    failing = eltwise_case(t, 12, 24, ch + 9, tm.EW_SUB, sa=0x0200, sb=0x0100, za=0x01,
                           zb=0x02, shift=9, a_where="spm", tile=4, tag=0x4430)
    following = eltwise_case(t, 6, 12, 2 * ch, tm.EW_MAX, asigned=0, osigned=0, sa=3, sb=5,
                             za=0x80, zb=0xF0, shift=2, ozp=0x10, tile=3, tag=0x4431)
    d = failing["job"]
    t.inject("spm", pixel_addr(d, d.a_addr, 150) + 8, 5, 61)
    t.run_jobs(*failing["pre"])
    t.clear_counters()
    fail_then_next(t, failing, following, "ECC_UE")
    t.counter("ECC_UE", 1)

    # A loaded again, so the job now gives its result
    t.run_jobs(*again(failing, 0x4432))
    t.expect(*failing["expect"])

    # DRAM: SLVERR on a B line of pixel 150, behind latency and backpressure
    t.memcfg(latency=150, bp_ar=40, bp_r=40, bp_aw=20, bp_w=20, seed=43)
    failing = eltwise_case(t, 12, 24, ch + 9, tm.EW_MUL, ofmt=tm.INT32, sa=0x0300,
                           sb=0x0500, za=0xFF, zb=0x04, tile=4, tag=0x4440)
    following = eltwise_case(t, 6, 12, 2 * ch, tm.EW_ADD, sa=0x0100, sb=0x0100, shift=1,
                             c_where="over_a", tile=3, tag=0x4441)
    d = failing["job"]
    t.error_range(0, "rd", tm.RESP_SLVERR, pixel_addr(d, d.b_addr, 150) + 16, 16)
    fail_then_next(t, failing, following, "RD_SLVERR")

    # with the error range gone the failed descriptor gives its result
    t.clear_error_ranges()
    t.run_jobs(*again(failing, 0x4442))
    t.expect(*failing["expect"])
    t.finish()

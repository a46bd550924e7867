# A failed in-place element-wise job is skipped, A is restored, and the job runs again
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from eltwise_common import eltwise_case  # noqa: E402

SEED = 4510


def pixel_addr(d, index):
    return d.a_addr + (index // d.in_w) * d.a_line + (index % d.in_w) * d.a_pix


def fail_and_skip(t, d, cause):
    t.run_jobs(d)
    if t.last_cause != tm.CAUSE[cause]:
        raise ValueError("the model ends job %#x with %s" % (d.tag, tm.CAUSES[t.last_cause]))
    t.check_alarms()
    t.clear_alarms()
    t.clear_err()
    t.skip()


def rerun(t, d, tag):
    again = tm.Descriptor(**d.f)
    again.set("tag", tag)
    t.run_jobs(again)
    if t.halted:
        raise ValueError("the model rejects job %#x" % tag)


def build(t):
    t.setup()
    t.memcfg(latency=150, bp_ar=30, bp_r=30, bp_aw=30, bp_w=30, seed=51)
    ch = t.channels

    # DRAM: SLVERR on the band of the third tile, after two tiles have been stored
    case = eltwise_case(t, 6, 8, ch + 3, tm.EW_ADD, sa=0x0100, sb=0x0100, za=0x01, zb=0x02,
                        shift=9, c_where="over_a", tile=2, tag=0x44C0)
    d = case["job"]
    size = d.in_h * d.a_line
    offset = d.a_addr - tm.DRAM_BASE
    backup = t.alloc(size)
    t.poke(backup, t.engine.dram[offset:offset + size].copy())
    t.error_range(0, "rd", tm.RESP_SLVERR, pixel_addr(d, 2 * 16 + 3), 16)
    fail_and_skip(t, d, "RD_SLVERR")
    t.clear_error_ranges()

    # A back from its copy, through the scratchpad
    spm = t.spm_alloc(size)
    t.resume()
    t.run_jobs(t.copy((backup, 0), (spm, 1), size, tag=0x44C1),
               t.copy((spm, 1), (d.a_addr, 0), size, tag=0x44C2))
    rerun(t, d, 0x44C3)
    t.expect(*case["expect"])

    # resident: a double-bit error in the third tile's band
    case = eltwise_case(t, 6, 8, ch + 3, tm.EW_SUB, sa=0x0100, sb=0x0100, za=0x01, zb=0x02,
                        shift=9, a_where="spm", b_where="spm", c_where="over_a", tile=2,
                        tag=0x44C8)
    d = case["job"]
    t.inject("spm", pixel_addr(d, 2 * 16 + 5) + 16, 9, 44)
    t.run_jobs(*case["pre"])
    fail_and_skip(t, d, "ECC_UE")

    # the COPY that loaded A restores it
    t.resume()
    t.run_jobs(case["pre"][0])
    rerun(t, d, 0x44C9)
    t.run_jobs(*case["post"])
    t.expect(*case["expect"])
    t.finish()

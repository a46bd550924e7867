# Random element-wise jobs on a fixed seed: shapes, operations, parameters and placements
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from eltwise_common import eltwise_case, run_case  # noqa: E402

SEED = 4550
JOBS = 16


def draw(t, number):
    rng = t.rng

    def pick(*choices):
        return choices[int(rng.integers(len(choices)))]

    in_h, in_w = int(rng.integers(1, 9)), int(rng.integers(1, 13))
    in_c = int(rng.integers(1, 3 * t.channels + 1))
    ofmt = pick(tm.INT8, tm.INT8, tm.INT4, tm.INT32)
    placement = pick("dram", "spm", "mixed", "over_a")
    a_where = "spm" if placement in ("spm", "mixed") else "dram"
    b_where = "spm" if placement == "spm" else pick("dram", "spm")
    c_where = "spm" if placement == "spm" else "dram"
    if placement == "over_a":
        # in place in DRAM only where the output pixel is A's pixel
        a_where = "dram" if ofmt == tm.INT8 else "spm"
        c_where = "over_a"
    if ofmt == tm.INT32 and c_where == "over_a":
        c_where = "dram"
    resident = "spm" in (a_where, b_where)
    gap = 0 if c_where == "over_a" and a_where == "dram" else pick(0, 0, 32 if resident else 16)
    op = int(rng.integers(0, 5))
    shift = pick(0, int(rng.integers(1, 24)), int(rng.integers(24, 64)))
    return eltwise_case(
        t, in_h, in_w, in_c, op, a_where=a_where, b_where=b_where, c_where=c_where,
        asigned=int(rng.integers(2)), bsigned=int(rng.integers(2)),
        osigned=int(rng.integers(2)), ofmt=ofmt,
        sa=pick(1, int(rng.integers(1, 1 << 16))), sb=pick(1, int(rng.integers(1, 1 << 16))),
        za=int(rng.integers(256)), zb=int(rng.integers(256)), shift=shift,
        act=int(rng.integers(3)), ozp=int(rng.integers(256)), cmin=int(rng.integers(256)),
        cmax=int(rng.integers(256)), tile=int(rng.integers(1, in_h + 1)), pix_gap=gap,
        line_gap=pick(0, 32), junk=bool(rng.integers(2)), tag=0x4600 + number)


def build(t):
    t.setup()
    t.memcfg(latency=100, bp_aw=32, bp_w=32, bp_b=32, bp_ar=32, bp_r=32, seed=55)
    for number in range(JOBS):
        run_case(t, draw(t, number))
    t.check_alarms()
    t.finish()

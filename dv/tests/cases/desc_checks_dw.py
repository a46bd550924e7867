# Depthwise descriptors that fail FORMAT or SHAPE, then legal ones at the limits
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from dw_common import dw_case  # noqa: E402

SEED = 3331


def variant(case, tag, **fields):
    d = tm.Descriptor(**case["job"].f)
    d.set("tag", tag)
    for name, value in fields.items():
        d.set(name, value)
    return d


def build(t):
    t.setup()
    t.memcfg(latency=20, bp_r=32, seed=3)
    ch = t.channels
    base = dw_case(t, 8, 8, ch + 4, pad=(1, 1, 1, 1), tile=4, tag=0xd400)
    group_slot = ch * 40
    bad = []

    # formats: INT4 input (a legal CONV pair), INT8 with INT4 weights, float
    # input, float output
    bad.append((variant(base, 0xd401, afmt=tm.INT4, bfmt=tm.INT4), "FORMAT"))
    bad.append((variant(base, 0xd402, bfmt=tm.INT4), "FORMAT"))
    bad.append((variant(base, 0xd403, afmt=tm.E4M3, bfmt=tm.E4M3, ofmt=tm.FP32), "FORMAT"))
    bad.append((variant(base, 0xd404, afmt=tm.BF16, bfmt=tm.BF16, ofmt=tm.BF16), "FORMAT"))
    bad.append((variant(base, 0xd405, ofmt=tm.FP16), "FORMAT"))
    bad.append((variant(base, 0xd406, ofmt=tm.E5M2), "FORMAT"))

    # shapes: N other than C (both ways), 7x7 and 3x11 kernels, a B slot one
    # row short of a group
    bad.append((variant(base, 0xd407, out_c=ch + 5), "SHAPE"))
    bad.append((variant(base, 0xd408, out_c=ch), "SHAPE"))
    bad.append((variant(base, 0xd409, kh=7, kw=7, pt=3, pl=3, pb=3, pr=3), "SHAPE"))
    bad.append((variant(base, 0xd40a, kh=3, kw=11, pl=5, pr=5), "SHAPE"))
    bad.append((variant(base, 0xd40b, b_slot=group_slot - 32), "SHAPE"))
    for d, cause in bad:
        got = t.engine.check(d)
        assert got == tm.CAUSE[cause], (hex(d.tag), tm.CAUSES[got], cause)

    # legal: a B slot of exactly one group, a K-run field and an element-wise
    # operation that a depthwise job ignores, and an 8 x 4 kernel (32 taps)
    exact = variant(base, 0xd40c, b_slot=group_slot, brun=1, ewop=7)
    assert t.engine.check(exact) == 0
    wide = dw_case(t, 12, 9, ch + 4, kernel=(8, 4), pad=(3, 1, 4, 2), padv=0x7F, tile=2,
                   ofmt=tm.INT4, osigned=0, tag=0xd40d, fresh=False)
    assert t.engine.check(wide["job"]) == 0

    t.submit(*[d for d, _ in bad], exact, wide["job"])
    t.doorbell()
    for number, (d, cause) in enumerate(bad):
        t.wait_irq()
        assert t.last_cause == tm.CAUSE[cause], (hex(d.tag), t.last_cause, cause)
        t.check_ring()
        t.clear_err()
        if number % 2:
            t.skip_resume()
        else:
            t.skip()
            t.rd("STATUS", tm.ST_HALTED, tm.ST_HALTED)
            t.rd("RING_HEAD", t.head)
            t.resume()
    t.wait_irq()
    t.check_ring()
    t.check_alarms()
    t.expect(*base["expect"])
    t.expect(*wide["expect"])
    t.finish()

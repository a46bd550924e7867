# Element-wise descriptors that fail OPCODE, FORMAT, ALIGN, RANGE and SHAPE, then a good one
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from eltwise_common import eltwise_case  # noqa: E402

SEED = 4450


def build(t):
    t.setup()
    ch = t.channels
    good = eltwise_case(t, 6, 8, ch + 4, tm.EW_MIN, sa=0x0101, sb=0x00FF, za=0x09, zb=0xF7,
                        shift=3, tile=3, tag=0x4460)
    base = good["job"]
    g = t.engine.geometry(base)
    band = g["tile_rows"] * g["in_w"] * g["a_pixel"]
    bad = []

    def variant(tag, **fields):
        d = tm.Descriptor(**base.f)
        d.set("tag", tag)
        for name, value in fields.items():
            d.set(name, value)
        bad.append(d)

    # operations 5 to 7, the first with a bad format too, which OPCODE hides
    variant(0x4450, ewop=5)
    variant(0x4451, ewop=6, afmt=tm.INT4, bfmt=tm.INT4)
    variant(0x4452, ewop=7)

    # INT4 and float inputs, mixed inputs, float outputs
    variant(0x4453, afmt=tm.INT4, bfmt=tm.INT4)
    variant(0x4454, afmt=tm.E4M3, bfmt=tm.E4M3, ofmt=tm.FP32)
    variant(0x4455, bfmt=tm.INT4)
    variant(0x4456, ofmt=tm.FP32)
    variant(0x4457, ofmt=tm.BF16)

    # B: a DRAM address off 16 bytes, a resident one off 32, and A's 16-byte
    # pixel stride, which B takes into the scratchpad
    variant(0x4458, b_addr=base.b_addr + 8)
    variant(0x4459, b_addr=0x1010, b_res=1)
    variant(0x445A, b_addr=0x1000, b_res=1, a_pix=base.a_pix + 16,
            a_line=base.in_w * (base.a_pix + 16))

    # B resident past the end of the scratchpad, and its staging region past it
    variant(0x445B, b_addr=t.spm_bytes - 2 * base.a_line, b_res=1)
    variant(0x445C, b_stg=t.spm_bytes - 2 * base.b_slot + 32)

    # a B slot one step short of the band of one tile
    variant(0x445D, b_slot=band - 32)

    expected = ["OPCODE"] * 3 + ["FORMAT"] * 5 + ["ALIGN"] * 3 + ["RANGE"] * 2 + ["SHAPE"]
    expected = [tm.CAUSE[name] for name in expected]
    for d, cause in zip(bad, expected):
        assert t.engine.check(d) == cause, (hex(d.tag), t.engine.check(d), cause)
    assert t.engine.check(base) == 0

    t.submit(*bad, base)
    t.doorbell()
    for number, cause in enumerate(expected):
        t.wait_irq()
        assert t.last_cause == cause, (number, t.last_cause, cause)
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
    t.expect(*good["expect"])
    t.finish()

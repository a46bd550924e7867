# B loaded once only when one B slot holds every group of the layer, counted by DMA_RD_BYTES
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from conv_common import conv_case  # noqa: E402

SEED = 2889


# The 28x28x32 to 64 convolution of conv_util in tiles of 7 rows, with A
# resident so that every DMA read after the clear is a B read. A slot of
# exactly the whole B loads it once. A slot 32 bytes short of it, or one of
# 12 KiB that holds a group but not all of them, streams B for every tile.
def build(t):
    t.setup()
    t.memcfg(latency=60, seed=2889)
    in_h = in_w = 28
    tiles = in_h // 7
    for number, short in enumerate((0, 32, None)):
        case = conv_case(t, in_h, in_w, 32, 64, pad=(1, 1, 1, 1), tile=7, a_where="spm",
                         tag=0xb10 + number)
        g = t.engine.geometry(case["job"])
        whole = g["groups"] * g["group_bytes"]
        slot = whole - short if short is not None else 12 * 1024
        if g["group_bytes"] > slot or (short != 0 and slot >= whole):
            raise ValueError("a B slot of %d bytes does not fit the case" % slot)
        t.set_staging(case["job"], {"b": slot})

        t.run_jobs(*case["pre"])
        t.clear_counters()
        t.run_jobs(case["job"])
        t.expect(*case["expect"])
        loaded = whole if slot >= whole else tiles * whole
        t.counter("DMA_RD_BYTES", loaded, loaded)
        t.counter("JOBS", 1, 1)
    t.check_alarms()
    t.finish()

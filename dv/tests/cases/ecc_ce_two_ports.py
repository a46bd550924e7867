# Corrected words found by the A and B readers of one job are all written back
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from conv_common import conv_case  # noqa: E402
from ecc_ce_row_writeback import again, check_clean, read_out  # noqa: E402

SEED = 4052


def flip_rows(t, rows, salt):
    """One flipped code bit in one word of every row, at a varying word and bit."""
    words = []
    for number, row in enumerate(rows):
        addr = row + 8 * ((number + salt) % 4)
        t.spm_flip(addr, (13 * number + salt) % 72)
        words.append(addr)
    return words


def flipped_job(t, case, a_rows, b_rows, tag):
    words = flip_rows(t, a_rows, 1) + flip_rows(t, b_rows, 2)
    t.clear_counters()
    t.read_corrects(*words)
    t.run_jobs(again(case["job"], tag), *case["post"])
    t.check_alarms()
    t.counter("ECC_CE", 1, len(words))
    t.counter("ECC_UE", 0, 0)
    t.expect(*case["expect"])
    check_clean(t, words)
    return words


def build(t):
    t.setup()
    ch = t.channels

    # Nine passes over one tile: the weight rows of a pass are read once, while
    # the A rows of the pass before it stream
    case = conv_case(t, 10, 10, 32, ch, pad=(1, 1, 1, 1), tile=10, a_where="spm",
                     b_where="spm", tag=0x4e0)
    t.run_jobs(*case["pre"])
    d = case["job"]
    g = t.engine.geometry(d)
    a_rows = [d.a_addr + 32 * n for n in range(100)]
    b_rows = [d.b_addr + 32 * n for n in range(9 * ch)]
    flipped_job(t, case, a_rows, b_rows, 0x4e1)
    read_out(t, [(d.a_addr, 32 * len(a_rows)), (d.b_addr, 32 * len(b_rows))], 0x4e2)

    # One pass in tiles of 32 rows: every A row is read once, while weights
    # are read again for each tile
    case = t.gemm_case(128, ch, 32, a_where="spm", b_where="spm", tile=32, tag=0x4e8)
    t.run_jobs(*case["pre"])
    d = case["job"]
    a_rows = [d.a_addr + 32 * n for n in range(128)]
    b_rows = [d.b_addr + 32 * n for n in range(ch)]
    flipped_job(t, case, a_rows, b_rows, 0x4e9)
    read_out(t, [(d.a_addr, 32 * len(a_rows)), (d.b_addr, 32 * len(b_rows))], 0x4ea)
    if g["passes"] != 9:
        raise ValueError("the convolution runs %d passes, expected 9" % g["passes"])
    t.finish()

# Words corrected by the A and B readers in one cycle are both written back
import os
import sys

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


def flipped_job(t, case, a_rows, b_rows, tag, coincide=False):
    """With coincide, ECC_CE must count fewer cycles than words: each row
    holds one flipped word, so some cycle corrected the reads of two ports."""
    words = flip_rows(t, a_rows, 1) + flip_rows(t, b_rows, 2)
    t.clear_counters()
    t.read_corrects(*words)
    t.run_jobs(again(case["job"], tag), *case["post"])
    t.check_alarms()
    t.counter("ECC_CE", 1, len(words) - 1 if coincide else len(words))
    t.counter("ECC_UE", 0, 0)
    t.expect(*case["expect"])
    check_clean(t, words)
    return words


def build(t):
    t.setup()
    ch = t.channels

    # Nine passes over one tile, so the weight rows of a pass are read once,
    # while the A rows of an earlier pass stream. Every fifth A and weight row
    # holds a flipped word: sparse enough for the write-back queue, and dense
    # enough that A and B reads correct words in one cycle on both builds.
    case = conv_case(t, 10, 10, 32, ch, pad=(1, 1, 1, 1), tile=10, a_where="spm",
                     b_where="spm", tag=0x4e0)
    t.run_jobs(*case["pre"])
    d = case["job"]
    if t.engine.geometry(d)["passes"] != 9:
        raise ValueError("the convolution does not run nine passes")
    a_rows = [d.a_addr + 32 * n for n in range(0, 100, 5)]
    b_rows = [d.b_addr + 32 * n for n in range(0, 9 * ch, 5)]
    flipped_job(t, case, a_rows, b_rows, 0x4e1, coincide=True)
    read_out(t, [(d.a_addr, 3200), (d.b_addr, 9 * ch * 32)], 0x4e2)
    t.finish()

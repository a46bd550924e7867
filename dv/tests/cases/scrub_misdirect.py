# Scrub write-back sent to another line of the same bank pair
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import scrub_ue_common as common  # noqa: E402

SEED = 6401

# Row 42 lives on pair 2 ^ 5 = 7 at line 5. With the write-back line held
# at zero, its corrected word lands on line 0 of pair 7, which is row 7.
ROW_X = 42
ROW_Y = 7
WORD = 1
BIT = 13


def pair(row):
    return (row ^ row >> 3 ^ row >> 6 ^ row >> 9) & 7


def build(t):
    assert pair(ROW_X) == pair(ROW_Y) and ROW_Y >> 3 == 0 and ROW_X >> 3 != 0
    t.setup()
    rows = 64
    source = t.alloc(rows * 32)
    t.poke(source, t.garbage(rows * 32))
    tensor = t.spm_alloc(rows * 32)
    t.run_jobs(t.copy((source, 0), (tensor, 1), rows * 32, tag=0x6400))

    x_addr = tensor + ROW_X * 32 + 8 * WORD
    y_addr = tensor + ROW_Y * 32 + 8 * WORD
    x_code = t.spm_code(x_addr)
    y_code = t.spm_code(y_addr)
    t.spm_flip(x_addr, BIT)

    # Hold the line through the scrub's pass over row X, then stop it
    # before the next sweep reads row Y
    t.fault("scrub_wb_line", mode="zeros", cycles=0, note="scrub write-back line held at 0")
    t.clear_counters()
    t.scrub(enable=1, interval=1)
    t.wait_event("counter", 1, tm.COUNTERS.index("SCRUB_CE"), timeout=common.sweep_timeout(t),
                 note="scrub found the flipped word")
    common.stop(t)
    t.fault_off("scrub_wb_line")
    t.counter("SCRUB_CE", 1, 1)
    t.counter("SCRUB_UE", 0, 0)
    t.counter("ECC_CE", 0, 0)
    t.counter("ECC_UE", 0, 0)
    t.rd("SCRUB_UE", 0)
    t.check_alarms()

    # Row X keeps its flipped bit, and row Y holds the code word of row X,
    # whose check bits carry the fold of the other address
    t.spm_peek(x_addr, expect_code=x_code ^ 1 << BIT)
    t.spm_peek(y_addr, expect_code=x_code)
    assert x_code != y_code
    t.engine.spm_poison.add(y_addr >> 3)

    # A port read of row X corrects its word
    out_x = t.alloc(32)
    t.poke(out_x, t.garbage(32))
    t.engine.events.append("ce")
    t.run_jobs(t.copy((tensor + ROW_X * 32, 1), (out_x, 0), 32, tag=0x6401))
    del t.engine.spm_flips[x_addr >> 3]
    t.check_alarms()
    t.counter("ECC_CE", 1)
    t.counter("ECC_UE", 0, 0)
    t.clear_alarms()
    t.expect(out_x, 32)
    t.wait(32)
    t.spm_peek(x_addr, expect_code=x_code)

    # A job that reads row Y ends with ECC_UE at the misdirected word
    out_y = t.alloc(32)
    t.poke(out_y, t.garbage(32))
    t.run_jobs(t.copy((tensor + ROW_Y * 32, 1), (out_y, 0), 32, tag=0x6402))
    t.check_alarms()
    t.counter("ECC_UE", 1)
    t.clear_alarms()
    t.clear_err()

    # row Y restored from DRAM, then read again
    t.skip_resume()
    t.run_jobs(t.copy((source + ROW_Y * 32, 0), (tensor + ROW_Y * 32, 1), 32, tag=0x6403),
               t.copy((tensor + ROW_Y * 32, 1), (out_y, 0), 32, tag=0x6404))
    t.check_alarms()
    t.expect(out_y, 32)
    t.finish()

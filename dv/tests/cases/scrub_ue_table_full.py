# Nine uncorrectable words for a table of eight: FULL, and the ninth reported every sweep
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import scrub_ue_common as common  # noqa: E402

SEED = 6601

# Free words in rows of their own, all well after row 0, so that each
# sweep has reported them before SWEEPS counts it
FIRST_ROW = 200
ROW_STEP = 37
WORDS = tm.SCRUB_UE_ENTRIES + 1


def build(t):
    t.setup()
    t.act("POLL", tm.CSR["STATUS"], tm.ST_STDONE, tm.ST_STDONE, 20000, note="start-up self-test")
    words = [(FIRST_ROW + ROW_STEP * n) * 32 + 8 * (n % 4) for n in range(WORDS)]
    for n, addr in enumerate(words):
        t.spm_flip(addr, n, 64 + n % 8)

    # first sweep: every word reported, the first eight entered
    t.clear_counters()
    t.scrub(enable=1, interval=1)
    common.wait_sweeps(t, 1)
    t.scrub_sweep()
    t.check_scrub()
    t.rd("SCRUB_UE", tm.SCRUB_UE_VALID | tm.SCRUB_UE_FULL | words[0], note="FULL and the first word")
    common.check_report(t)

    # second sweep: only the word left out is reported again
    common.wait_sweeps(t, 2)
    t.scrub_sweep()
    t.check_scrub()
    t.counter("SCRUB_UE", WORDS + 1, WORDS + 1)
    common.check_report(t)

    # A port write to the fourth word frees its entry
    common.stop(t)
    source = t.alloc(32)
    t.poke(source, t.garbage(32))
    t.run_jobs(t.copy((source, 0), (words[3] // 32 * 32, 1), 32, tag=0x6600))
    t.scrub_ue_reg &= ~tm.SCRUB_UE_FULL
    t.rd("SCRUB_UE", t.scrub_ue_reg, note="an entry free")
    t.spm_peek(words[3], expect_code=t.spm_code(words[3]))

    # third sweep enters the last word, and the fourth reports nothing
    t.scrub(enable=1, interval=1)
    common.wait_sweeps(t, 3)
    t.scrub_sweep()
    t.check_scrub()
    t.counter("SCRUB_UE", WORDS + 2, WORDS + 2)
    common.check_report(t)
    common.wait_sweeps(t, 4)
    t.scrub_sweep()
    t.check_scrub()
    t.check_alarms()
    t.rd("IRQ_STATUS", 0)
    common.stop(t)
    common.check_reads(t)
    t.counter("ECC_UE", 0, 0)
    t.finish()

# Accumulator read after write at the row timeline's numbers, with resident operands
import tad_model as tm

SEED = 7169

PASS_SPACING = 71
PASSES = 6


# Row m of pass k is written at t + 69 and seen from t + 70, and row m of pass
# k + 1 issues no earlier than t + 71. A pass of 71 rows therefore reads every
# seed in the second cycle after its write and never waits on the spacing,
# and wrong seeds would show in the output or as an ECC_UE of the stale
# generation. A shorter pass waits 71 - P cycles at each boundary. The second
# pass finds its B half loaded and waits on the spacing alone, but later
# passes under the full-rate length (105 rows large, 89 small) also wait for
# their B half, and that wait may hide the spacing one, so only the range is
# checked.
def build(t):
    t.setup()
    t.memcfg(latency=40, seed=9)
    ch = t.channels
    for number, (m, tile) in enumerate(((64, 64), (70, 70), (71, 71), (142, 71), (72, 72))):
        case = t.gemm_case(m, ch, PASSES * 32, a_where="spm", b_where="spm", tile=tile,
                           tag=0x7100 + number)
        t.run_jobs(*case["pre"])
        t.clear_counters()
        t.run_jobs(case["job"])
        t.expect(*case["expect"])
        boundaries = -(-m // tile) * PASSES - 1
        short = max(PASS_SPACING - tile, 0)
        t.counter("ROWS", m * PASSES, m * PASSES)
        t.counter("STALL_SPACING", short, boundaries * short)
        t.spm_next = 0
    t.check_alarms()
    t.finish()

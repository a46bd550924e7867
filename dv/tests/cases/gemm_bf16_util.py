# BF16 GEMM M=256, N=K=128 with every operand resident, and its utilization
import tad_model as tm

SEED = 4343


def build(t):
    t.setup()
    m, n, k = 256, 128, 128
    case = t.gemm_case(m, n, k, afmt=tm.BF16, ofmt=tm.BF16, a_where="spm", b_where="spm",
                       c_where="spm", tile=256, tag=0x610)

    # operands in first, then the GEMM alone between doorbell and interrupt
    t.run_jobs(*case["pre"])
    t.clear_counters()
    t.run_jobs(case["job"])

    # 16 BF16 elements a row, so a row is 512 MACs on the large build; no target is specified
    rows = m * (n // t.channels) * (k // 16)
    t.act("MEASURE", rows, 0, note="utilization")
    t.counter("JOBS", 1, 1)
    t.run_jobs(*case["post"])
    t.expect(*case["expect"])
    t.finish()

# INT8 GEMM M=256, N=K=128 with every operand resident, and its utilization

SEED = 4242


def build(t):
    t.setup()
    m, n, k = 256, 128, 128
    case = t.gemm_case(m, n, k, a_where="spm", b_where="spm", c_where="spm", tile=256, tag=0x600)

    # operands in first, then the GEMM alone between doorbell and interrupt
    t.run_jobs(*case["pre"])
    t.clear_counters()
    t.run_jobs(case["job"])
    rows = m * (n // t.channels) * (k // 32)
    t.act("MEASURE", rows, 90, note="utilization")
    t.counter("JOBS", 1, 1)
    t.run_jobs(*case["post"])
    t.expect(*case["expect"])
    t.finish()

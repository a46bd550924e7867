# INT8 GEMM with A, B and C in DRAM behind 150 cycles of latency and backpressure

SEED = 1505


def build(t):
    t.setup()
    t.memcfg(latency=150, bp_aw=64, bp_w=64, bp_b=64, bp_ar=64, bp_r=64, seed=77)
    ch = t.channels
    m, n, k = 300, 3 * ch, 160

    # B streams through its slots: one group per slot
    case = t.gemm_case(m, n, k, tile=128, tag=0x700, a_stride=256)
    t.clear_counters()
    t.run_jobs(case["job"])
    t.counter("ROWS", m * 3 * 5, m * 3 * 5)
    t.expect(*case["expect"])

    # B slot holding every group, so B is loaded once
    case = t.gemm_case(200, 2 * ch, 96, tile=96, tag=0x701, staging={"b_all": True},
                       asigned=0, osigned=0)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])
    t.finish()

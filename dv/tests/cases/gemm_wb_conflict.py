# Resident C tile on the bank pairs of the A stream, with its utilization
import tad_model as tm

SEED = 4343

# Row addresses 4,096 rows apart share a bank pair, because the pair hash
# reads row bits 11:0 only
ALIAS = 4096 * 32
C_BASE = 2 * ALIAS
LAGS = [0, 60, 80]


def build(t):
    t.setup()
    ch = t.channels

    # four groups of four passes: C pixel q on the pairs of A pixel q
    m, n, k = 256, 4 * ch, 128
    case = t.gemm_case(m, n, k, a_where="spm", b_where="spm", c_where="spm", tile=256,
                       tag=0xB00)
    job = case["job"]
    job.set("c_addr", job.a_addr + ALIAS)
    case["post"][0].set("a_addr", job.a_addr + ALIAS)
    t.run_jobs(*case["pre"])
    t.clear_counters()
    t.run_jobs(job)
    t.act("MEASURE", m * 4 * 4, 90, note="utilization, C on the pairs of A")
    t.counter("STALL_CREDIT", 0, m * 4 * 4 // 100)
    t.run_jobs(*case["post"])
    t.expect(*case["expect"])

    # One pass per pixel, with A and C pixels four rows apart. C sits lag
    # pixels ahead on the same pairs, so the write-back of pixel q falls on
    # the pair the A stream reads for pixel q + lag.
    m, n, k, stride = 1024, ch, 32, 128
    a_vals = t.rand_elems((m, k), tm.INT8, 1)
    w_vals = t.rand_elems((n, k), tm.INT8, 1)
    params = t.auto_params(n, k, tm.INT8, 1, 1)
    a_dram = t.put_rows(a_vals, tm.INT8, stride)
    image, _ = t.weight_image(w_vals, params, tm.INT8)
    b_dram = t.alloc(image.size)
    t.poke(b_dram, image)
    a_spm, b_spm = 0, m * stride
    t.run_jobs(t.copy((a_dram, 0), (a_spm, 1), m * stride),
               t.copy((b_dram, 0), (b_spm, 1), image.size))

    for number, lag in enumerate(LAGS):
        c_spm = a_spm + C_BASE + lag * stride
        c_dram = t.alloc(m * stride)
        t.poke(c_dram, t.garbage(m * stride))
        job = t.gemm(m, n, k, (a_spm, 1), (b_spm, 1), (c_spm, 1), a_stride=stride, tile=256,
                     tag=0xB10 + number)
        job.set("c_pix", stride)
        job.set("c_line", stride)
        t.clear_counters()
        t.run_jobs(job)
        t.act("MEASURE", m, 0, 1 << 31 | lag, note="utilization, lag %d" % lag)
        t.counter("STALL_CREDIT", 0, m // 100)
        t.run_jobs(t.copy((c_spm, 1), (c_dram, 0), m * stride))
        t.expect(c_dram, m * stride)
    t.finish()

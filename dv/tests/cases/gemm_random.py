# Random GEMM jobs, each drawn from its own seed
import numpy as np

import tad_model as tm

SEED = 5150
JOB_SEEDS = [13, 106, 78, 5, 16, 26, 4, 6, 2]


def draw(rng, channels):
    """Shape and settings of one job."""
    afmt = tm.INT8 if rng.random() < 0.6 else tm.INT4
    ofmt = [tm.INT8, tm.INT4, tm.INT32][rng.integers(3)]
    m = int(rng.integers(1, 301))
    k = int(rng.integers(1, 257 if afmt == tm.INT8 else 385))
    groups = int(rng.integers(1, 4))
    n = int(rng.integers((groups - 1) * channels + 1, groups * channels + 1))
    where = {t: "spm" if rng.random() < 0.35 else "dram" for t in "abc"}

    tile = min(m, 256) if rng.random() < 0.3 else int(rng.integers(1, min(m, 256) + 1))
    pixel = tm.chunk_bytes(k, afmt)
    passes = pixel // 32
    brun = int(rng.integers(1, passes + 1)) if passes > 1 and rng.random() < 0.5 else 0
    settings = dict(afmt=afmt, ofmt=ofmt, tile=tile, brun=brun,
                    asigned=int(rng.integers(2)), bsigned=int(rng.integers(2)),
                    osigned=int(rng.integers(2)), act=int(rng.integers(3)))

    # zero point and clamp bounds inside the output range
    lo, hi = tm.int_range(ofmt if ofmt != tm.INT32 else tm.INT8, settings["osigned"])
    cmin, cmax = sorted(int(v) for v in rng.integers(lo, hi + 1, 2))
    settings.update(ozp=int(rng.integers(lo, hi + 1)), cmin=cmin, cmax=cmax)

    stride = None
    if where["a"] == "dram" and rng.random() < 0.3:
        stride = pixel + 16 * int(rng.integers(1, 5))
    memory = dict(latency=int(rng.integers(20, 200)), bp_aw=int(rng.integers(0, 64)),
                  bp_w=int(rng.integers(0, 64)), bp_b=int(rng.integers(0, 64)),
                  bp_ar=int(rng.integers(0, 64)), bp_r=int(rng.integers(0, 64)),
                  seed=int(rng.integers(1, 1000)))
    return m, n, k, where, stride, settings, memory


def build(t):
    t.setup()
    for number, job_seed in enumerate(JOB_SEEDS):
        rng = np.random.default_rng(job_seed)

        # draw again while the operands do not fit the scratchpad
        while True:
            m, n, k, where, stride, settings, memory = draw(rng, t.channels)
            t.spm_next = 0
            t.stage_low = t.spm_bytes
            try:
                case = t.gemm_case(m, n, k, a_where=where["a"], b_where=where["b"],
                                   c_where=where["c"], a_stride=stride, tag=0xA00 + number,
                                   **settings)
                break
            except ValueError:
                continue

        t.memcfg(**memory)
        summary = "job %d seed %d: M %d N %d K %d A %s B %s C %s %s" % (
            number, job_seed, m, n, k, where["a"], where["b"], where["c"],
            " ".join("%s %s" % item for item in sorted(settings.items())))
        t.act("NOTE", number, note=summary)
        t.run_jobs(*case["pre"], case["job"], *case["post"])
        assert t.last_cause == 0, summary
        t.expect(*case["expect"])
    t.finish()

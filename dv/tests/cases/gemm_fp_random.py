# Random float GEMM jobs, each drawn from its own seed
import numpy as np

import tad_model as tm

SEED = 7116
JOB_SEEDS = [21, 8, 77, 3, 40, 12, 95, 61]

# operand exponent ranges that keep most sums finite in FP32
SPREAD = {tm.E4M3: (-6, 6), tm.E5M2: (-10, 10), tm.BF16: (-20, 20), tm.FP16: (-10, 10)}


def draw(rng, channels):
    """Shape and settings of one job."""
    afmt = tm.FLOAT_IN[rng.integers(len(tm.FLOAT_IN))]
    ofmt = tm.FLOAT_OUT[rng.integers(len(tm.FLOAT_OUT))]
    m = int(rng.integers(1, 201))
    k = int(rng.integers(1, 161))
    groups = int(rng.integers(1, 4))
    n = int(rng.integers((groups - 1) * channels + 1, groups * channels + 1))
    where = {t: "spm" if rng.random() < 0.35 else "dram" for t in "abc"}

    tile = min(m, 256) if rng.random() < 0.3 else int(rng.integers(1, min(m, 256) + 1))
    passes = tm.chunk_bytes(k, afmt) // 32
    brun = int(rng.integers(1, passes + 1)) if passes > 1 and rng.random() < 0.5 else 0
    cmin, cmax = sorted(int(v) for v in rng.integers(-128, 128, 2))
    settings = dict(afmt=afmt, ofmt=ofmt, tile=tile, brun=brun, fsat=int(rng.integers(2)),
                    act=(0, 0, 1, 2)[rng.integers(4)], cmin=cmin, cmax=cmax)

    stride = None
    if where["a"] == "dram" and rng.random() < 0.3:
        stride = tm.chunk_bytes(k, afmt) + 16 * int(rng.integers(1, 5))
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
            afmt = settings["afmt"]
            low, high = SPREAD[afmt]
            acts = t.sweep_float((m, k), afmt, low, high)
            weights = t.rand_float((n, k), afmt, (low // 2, high // 2))
            try:
                case = t.gemm_case(m, n, k, a_where=where["a"], b_where=where["b"],
                                   c_where=where["c"], a_stride=stride, acts=acts,
                                   weights=weights, tag=0x7100 + number, **settings)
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

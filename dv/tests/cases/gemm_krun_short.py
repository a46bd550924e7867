# GEMMs whose K runs follow runs of fewer rows than the pass spacing
import tad_model as tm

SEED = 4620


# With A and B resident the first row of a K run can issue a few cycles after
# the last row of the run before it, whose accumulator writes land
# TAD_ACC_WR_LAT cycles after their issue. The results and the alarms show
# whether the run read its seeds before they were written.
def build(t):
    t.setup()
    t.memcfg(latency=40, seed=5)
    ch = t.channels
    shapes = [
        # m, k in elements, tile rows, passes per run
        (16, 4 * 32, 16, 1),
        (8, 7 * 32, 8, 3),
        (144, 4 * 32, 128, 2),
        (40, 6 * 32, 40, 4),
        (1, 3 * 32, 1, 1),
    ]
    for number, (m, k, tile, brun) in enumerate(shapes):
        case = t.gemm_case(m, ch, k, a_where="spm", b_where="spm", tile=tile, brun=brun,
                           tag=0x4620 + number)
        t.run_jobs(*case["pre"])
        t.run_jobs(case["job"])
        t.expect(*case["expect"])
        t.spm_next = 0
    t.check_alarms()
    t.finish()

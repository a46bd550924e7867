# Tiles shorter than the pass spacing, and a partial last tile

SEED = 2020


def build(t):
    t.setup()
    ch = t.channels
    case = t.gemm_case(70, 2 * ch, 128, tile=20, tag=0x800)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])

    # a single pixel per tile, resident operands
    case = t.gemm_case(5, ch, 64, a_where="spm", b_where="spm", tile=1, tag=0x801)
    t.run_jobs(*case["pre"], case["job"])
    t.expect(*case["expect"])

    # the whole layer shorter than the spacing, one pass
    case = t.gemm_case(9, ch, 32, tile=9, tag=0x802)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])
    t.finish()

# Write beats taken by the memory ahead of their AW, under heavy AW backpressure
import tad_model as tm

SEED = 4410


def build(t):
    t.setup()
    t.memcfg(latency=40, bp_aw=192, bp_w=48, bp_b=32, seed=4410, w_early=True)

    # one- and three-beat bursts from the scratchpad, each line its own burst
    planes, lines = 4, 8
    for length, tag in ((16, 0x41), (48, 0x42)):
        src = t.alloc(planes * lines * 64)
        t.poke(src, t.garbage(planes * lines * 64))
        spm = t.spm_alloc(planes * lines * 64)
        dst = t.alloc(planes * lines * 96)
        t.poke(dst, t.garbage(planes * lines * 96))
        load = t.copy((src, 0), (spm, 1), length, lines, planes, src_line=64,
                      src_plane=lines * 64, dst_line=64, dst_plane=lines * 64, tag=tag)
        store = t.copy((spm, 1), (dst, 0), length, lines, planes, src_line=64,
                       src_plane=lines * 64, dst_line=96, dst_plane=lines * 96, tag=tag | 0x80)
        t.run_jobs(load, store)
        t.expect(dst, planes * lines * 96)

    # full-size C bursts of a GEMM
    case = t.gemm_case(96, t.channels, 64, tile=48, tag=0x443)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])

    t.check_alarms()
    t.counter("LOCKSTEP", 0, 0)
    t.act("WEARLY", 40, note="write beats ahead of AW")
    t.finish()

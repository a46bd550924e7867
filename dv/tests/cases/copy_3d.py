# COPY in both directions with three-dimensional strides

SEED = 3303


def build(t):
    t.setup()

    # DRAM to scratchpad to DRAM, gaps between lines and planes
    planes, lines, length = 3, 4, 48
    src = t.alloc(planes * 320)
    t.poke(src, t.garbage(planes * 320))
    spm = t.spm_alloc(planes * 288)
    dst = t.alloc(planes * 400 + 64)
    t.poke(dst, t.garbage(planes * 400 + 64))
    load = t.copy((src, 0), (spm, 1), length, lines, planes, src_line=64, src_plane=320,
                  dst_line=64, dst_plane=288, tag=0x31)
    store = t.copy((spm, 1), (dst + 32, 0), length, lines, planes, src_line=64, src_plane=288,
                   dst_line=80, dst_plane=400, tag=0x32)
    t.run_jobs(load, store)
    t.expect(dst, planes * 400 + 64)

    # Long contiguous lines that cross 4 KiB pages and need several bursts
    length, lines, planes = 1056, 6, 2
    src = t.alloc(0x4000) + 0xf00
    t.poke(src, t.garbage(length * lines * planes))
    spm = t.spm_alloc(length * lines * planes + 32 * planes)
    dst = t.alloc(0x4000) + 0x7f0
    t.poke(dst, t.garbage(length * lines * planes + 1024))
    load = t.copy((src, 0), (spm, 1), length, lines, planes, tag=0x33,
                  dst_line=length, dst_plane=length * lines + 32)
    store = t.copy((spm, 1), (dst, 0), length, lines, planes, tag=0x34,
                   src_line=length, src_plane=length * lines + 32,
                   dst_line=length, dst_plane=length * lines + 512)
    t.run_jobs(load, store)
    t.expect(dst, length * lines * planes + 1024)

    t.counter("JOBS", 4, 4)
    t.finish()

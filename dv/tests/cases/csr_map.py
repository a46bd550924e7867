# Register map edges: unmapped offsets, ignored writes and read-back of the injection registers
import tad_model as tm

SEED = 2121


def build(t):
    t.setup(ring_size=16)
    ch = t.channels

    # unmapped offsets read as zero and ignore writes
    for offset in (0x04C, 0x068, 0x0FC, 0x198, 0xFFC):
        t.wr(offset, 0xFFFFFFFF, note="unmapped write")
        t.rd(offset, 0, note="unmapped read")

    # read-only registers keep their values
    t.wr("ID", 0)
    t.rd("ID", tm.ID_VALUE)
    t.wr("RING_HEAD", 5)
    t.rd("RING_HEAD", 0)

    # a tail not below RING_SIZE is ignored
    t.wr("RING_TAIL", 16, note="tail at the ring size")
    t.rd("RING_TAIL", 0)
    t.wr("RING_TAIL", 0xFFFF, note="tail past the ring size")
    t.rd("RING_TAIL", 0)

    # injection registers read back while disarmed
    t.wr("INJ_ADDR", 0x1234_5678)
    t.rd("INJ_ADDR", 0x1234_5678)
    t.wr("INJ_CTRL", 0x0009_0506, note="target, double, bits 5 and 9, not armed")
    t.rd("INJ_CTRL", 0x0009_0506, 0x007F_7F07)
    t.wr("INJ_CTRL", 0)
    t.rd("INJ_CTRL", 0, 0x007F_7F07)

    # scrub registers: INTERVAL and ENABLE read back, the rest is read-only
    # or zero while the scrub has never run
    t.wr("SCRUB_CTRL", 0xFFFF_FFFE, note="INTERVAL all ones, scrub off")
    t.rd("SCRUB_CTRL", 0xFFFF_0000)
    t.wr("SCRUB_CTRL", 0x0007_0000)
    t.rd("SCRUB_CTRL", 0x0007_0000)
    t.wr("SCRUB_CTRL", 0)
    for reg in ("SCRUB_ROW", "SCRUB_SWEEPS", "SCRUB_UE"):
        t.wr(reg, 0xFFFF_FFFF, note="write to " + reg)
        t.rd(reg, 0)
    t.wr(t.counter_addr("SCRUB_READS"), 0xFFFF_FFFF, note="write to a counter")
    t.counter("SCRUB_READS", 0, 0)

    # address bits 1:0 are ignored
    t.rd(tm.CSR["RING_SIZE"] + 2, 16)
    t.rd(tm.CSR["ID"] + 3, tm.ID_VALUE)

    # the engine still runs a job
    case = t.gemm_case(32, ch, 32, tile=32, tag=0x2100)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])
    t.finish()

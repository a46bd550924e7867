# ENABLE cleared and set again, with the tail at zero, while the last job of a used ring runs
import tad_model as tm

SEED = 4201

FIRST = 4096
LAST = 65536


def copy_in(t, nbytes, tag):
    src = t.alloc(nbytes)
    t.poke(src, t.garbage(nbytes))
    spm = t.spm_alloc(nbytes)
    return t.copy((src, 0), (spm, 1), nbytes, tag=tag), spm


def build(t):
    t.setup(ring_size=4)
    t.memcfg(latency=150, seed=12)

    # descriptors 0 to 2 run
    early = [copy_in(t, FIRST, 0x4200 + number)[0] for number in range(3)]
    t.run_jobs(*early)

    # descriptor 3 runs long enough for three CTRL writes
    last, spm = copy_in(t, LAST, 0x4203)
    index, = t.submit(last)
    assert index == 3 and t.tail == 0
    t.axi_keep("ar_desc")
    t.act("CNTKEEP", tm.COUNTERS.index("JOBS"))
    t.act("CNTKEEP", tm.COUNTERS.index("DMA_RD_BYTES"))
    t.act("DOORBELL", t.tail)
    t.wait_event("desc", 1, timeout=20000, note="descriptor 3 fetched")
    t.wait(500)
    t.act("MEMBUSY", 1, note="descriptor 3 running")
    t.restart_ring(open_job=index)
    t.rd("STATUS", tm.ST_BUSY, tm.ST_BUSY, note="descriptor 3 still running")

    # the job reports its own index at its interrupt, and the empty ring at
    # head 0 fetches nothing
    t.act("WAITIRQ", 40000)
    t.rd("LAST_JOB", t.last_job, note="LAST_JOB at the interrupt")
    t.rd("RING_HEAD", 0, note="RING_HEAD at the interrupt")
    t.wait_irq()
    t.check_ring()
    t.wait(3000)
    t.rd("STATUS", tm.ST_IDLE, tm.ST_IDLE | tm.ST_BUSY | tm.ST_HALTED, note="ring empty")
    t.check_ring()
    t.axi_count("ar_desc", 1)
    t.act("CNTREL", tm.COUNTERS.index("JOBS"), 1, 1, note="one job ended")
    t.act("CNTREL", tm.COUNTERS.index("DMA_RD_BYTES"), LAST, LAST, note="only its reads")

    # a new descriptor at index 0 runs
    dst = t.alloc(FIRST)
    again, = t.run_jobs(t.copy((spm, 1), (dst, 0), FIRST, tag=0x4204))
    assert again == 0
    t.axi_count("ar_desc", 2)
    t.expect(dst, FIRST)
    t.finish()

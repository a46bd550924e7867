# Software abort with the C slots full behind a slow write channel
import tad_model as tm

SEED = 1515


def build(t):
    t.setup()
    ch = t.channels
    m, k = 1024, 32
    case = t.gemm_case(m, ch, k, a_where="spm", b_where="spm", tile=32, tag=0xE00)
    t.run_jobs(*case["pre"])

    t.memcfg(latency=150, bp_aw=128, bp_w=192, bp_b=128, seed=3)
    index, = t.submit(case["job"])
    t.doorbell(outcomes={index: tm.CAUSE["ABORT"]})
    t.wait(2000)
    t.act("MEMBUSY", 2, note="writes outstanding")
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_ABORT, note="abort")
    t.wait_irq()
    t.check_ring()
    t.rd("STATUS", 0, tm.ST_FATAL | 0x80)
    t.clear_err()

    # resume runs the aborted job again, in full
    t.memcfg(latency=150, bp_w=64, seed=4)
    t.resume()
    t.wait_irq()
    t.check_ring()
    t.expect(*case["expect"])

    # abort with nothing running does nothing
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_ABORT, note="idle abort")
    t.check_ring()
    t.finish()

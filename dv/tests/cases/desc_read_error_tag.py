# A descriptor fetch that fails on its last or its first beat reports tag 0 and DESC_RD
import tad_model as tm

SEED = 2627

TAG = 0x5A5A


def fail_and_resume(t, case, beat):
    index, = t.submit(case["job"])
    t.error_range(0, "rd", tm.RESP_SLVERR, t.desc_addr(index) + 16 * beat, 16, beat=True)
    t.doorbell(outcomes={index: tm.CAUSE["DESC_RD"]})
    t.wait_irq()
    t.check_ring()
    t.act("CHKERRADDR", 0, note="descriptor burst")
    t.rd("ERR_DETAIL", tm.RESP_SLVERR, 0xFF)
    t.clear_err()

    t.clear_error_ranges()
    t.resume()
    t.wait_irq()
    t.check_ring()
    t.expect(*case["expect"])


def build(t):
    t.setup(ring_size=4)
    t.memcfg(latency=80, seed=27)
    ch = t.channels

    # beat 7, at ring index 0
    first = t.gemm_case(32, ch, 32, tile=32, tag=TAG)
    fail_and_resume(t, first, 7)

    # beat 0, at ring index 0 again after a restart of the ring
    t.restart_ring()
    t.rd("RING_HEAD", 0)
    second = t.gemm_case(32, ch, 32, tile=32, tag=TAG)
    fail_and_resume(t, second, 0)
    t.finish()

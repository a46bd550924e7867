# SLVERR and DECERR on data reads in mid-layer, then recovery
import tad_model as tm

SEED = 707


def build(t):
    t.setup()
    t.memcfg(latency=150, bp_r=40, bp_ar=40, seed=5)
    ch = t.channels
    m, k = 192, 96
    pixel = tm.chunk_bytes(k, tm.INT8)
    slverr = t.gemm_case(m, 2 * ch, k, tile=64, tag=0xA00)
    decerr = t.gemm_case(m, ch, k, tile=64, tag=0xA01)
    good = t.gemm_case(m, 2 * ch, k, tile=64, tag=0xA02)

    # the faults sit in the third tile of A
    t.error_range(0, "rd", tm.RESP_SLVERR, slverr["job"].a_addr + 150 * pixel + 32, 16)
    t.error_range(1, "rd", tm.RESP_DECERR, decerr["job"].a_addr + 140 * pixel, 16)

    t.submit(slverr["job"], decerr["job"], good["job"])
    t.doorbell()
    t.wait_irq()
    t.check_ring()
    t.clear_err()

    t.skip_resume()
    t.wait_irq()
    t.check_ring()
    t.clear_err()

    t.skip_resume()
    t.wait_irq()
    t.check_ring()
    t.expect(*good["expect"])
    t.finish()

# SLVERR and DECERR on write responses in mid-layer, then recovery
import tad_model as tm

SEED = 808


def build(t):
    t.setup()
    t.memcfg(latency=150, bp_b=40, bp_w=40, seed=9)
    ch = t.channels
    m, k = 192, 64
    slverr = t.gemm_case(m, 2 * ch, k, tile=64, tag=0xB00)
    decerr = t.gemm_case(m, ch, k, tile=64, tag=0xB01)
    good = t.gemm_case(m, 2 * ch, k, tile=64, tag=0xB02)

    out = slverr["job"].c_pix
    t.error_range(0, "wr", tm.RESP_SLVERR, slverr["job"].c_addr + 130 * out, 16)
    out = decerr["job"].c_pix
    t.error_range(1, "wr", tm.RESP_DECERR, decerr["job"].c_addr + 100 * out + 16, 16)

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

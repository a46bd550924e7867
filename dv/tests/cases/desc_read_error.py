# SLVERR and DECERR on a descriptor fetch end the job with DESC_RD; resume fetches it again
import tad_model as tm

SEED = 2626


def build(t):
    t.setup()
    t.memcfg(latency=80, bp_r=32, seed=26)
    ch = t.channels
    for number, resp in enumerate((tm.RESP_SLVERR, tm.RESP_DECERR)):
        case = t.gemm_case(32, ch, 32, tile=32, tag=0)
        index, = t.submit(case["job"])
        t.error_range(0, "rd", resp, t.desc_addr(index) + 64, 16)
        t.doorbell(outcomes={index: tm.CAUSE["DESC_RD"]})
        t.wait_irq()
        t.check_ring()
        t.act("CHKERRADDR", 0, note="failing descriptor burst")
        t.rd("ERR_DETAIL", resp, 0xFF)
        t.clear_err()

        t.clear_error_ranges()
        t.resume()
        t.wait_irq()
        t.check_ring()
        t.expect(*case["expect"])
    t.finish()

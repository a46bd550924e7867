# RESUME runs the failed descriptor again; SKIP moves past it
import tad_model as tm

SEED = 2121


def build(t):
    t.setup()
    t.memcfg(latency=60)
    ch = t.channels
    m, k = 128, 64
    pixel = tm.chunk_bytes(k, tm.INT8)
    flaky = t.gemm_case(m, ch, k, tile=64, tag=0x2101)
    good = t.gemm_case(m, ch, k, tile=64, tag=0x2102)
    t.submit(tm.Descriptor(opcode=0x0A, tag=0x2100), flaky["job"], good["job"])
    t.error_range(0, "rd", tm.RESP_SLVERR, flaky["job"].a_addr + 100 * pixel, 16)

    # a bad opcode fails again on resume, and the log overflows
    t.doorbell()
    t.wait_irq()
    t.check_ring()
    t.resume()
    t.wait_irq()
    t.check_ring()
    t.clear_err()

    # skip alone leaves the ring halted on the next descriptor
    t.skip()
    t.rd("STATUS", tm.ST_HALTED, tm.ST_HALTED)
    t.rd("RING_HEAD", t.head)
    t.rd("LAST_CAUSE", 1, 0x1F)

    # the read error fails the job; once the memory is fixed resume repeats it
    t.resume()
    t.wait_irq()
    t.check_ring()
    t.clear_err()
    t.clear_error_ranges()
    t.resume()
    t.wait_irq()
    t.check_ring()
    t.expect(*flaky["expect"])
    t.expect(*good["expect"])
    t.finish()

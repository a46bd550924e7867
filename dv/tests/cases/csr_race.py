# W1C clears of IRQ_STATUS swept across the cycle of the hardware set
import tad_model as tm

SEED = 1818


def build(t):
    t.setup()
    t.memcfg(latency=20)
    ch = t.channels
    for offset in range(8):
        case = t.gemm_case(32, ch, 32, tile=32, tag=0x1800 + offset)
        t.submit(case["job"])
        t.doorbell()
        t.act("RACE", tm.IRQ_DONE, offset, 50000)
        t.irq_status &= ~tm.IRQ_DONE
        t.check_ring()
        t.expect(*case["expect"])

    # the same for ERROR, set by a failing descriptor
    for offset in range(4):
        t.submit(tm.Descriptor(opcode=0x7F, tag=0x1810 + offset))
        t.doorbell()
        t.act("RACE", tm.IRQ_ERROR, offset, 50000)
        t.irq_status &= ~tm.IRQ_ERROR
        t.check_ring()
        t.clear_err()
        t.skip_resume()
    t.finish()

# Two failing descriptors without clearing the error log: the second sets OVERFLOW
import tad_model as tm

SEED = 2207


def build(t):
    t.setup()
    ch = t.channels
    first = tm.Descriptor(opcode=0x09, tag=0x2201)
    case = t.gemm_case(32, ch, 32, tile=32, tag=0x2202)
    case["job"].set("in_h", 0)
    good = t.gemm_case(64, ch, 64, tile=32, tag=0x2203)
    t.submit(first, case["job"], good["job"])
    t.doorbell()
    t.wait_irq()
    assert t.last_cause == 1
    t.check_ring()
    t.skip_resume()
    t.wait_irq()
    assert t.last_cause == 5
    assert t.err_info & tm.ERRI_OVERFLOW
    t.check_ring()
    t.clear_err()
    t.check_ring()
    t.skip_resume()
    t.wait_irq()
    t.check_ring()
    t.expect(*good["expect"])
    t.finish()

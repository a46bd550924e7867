# One descriptor for each check cause; each halts the ring and is skipped
import tad_model as tm

SEED = 1919


def build(t):
    t.setup()
    ch = t.channels
    bad = []

    bad.append(tm.Descriptor(opcode=0x09, tag=0x1901))
    case = t.gemm_case(32, ch, 32, tile=32, tag=0x1902)
    case["job"].set("bfmt", tm.INT4)
    bad.append(case["job"])
    case = t.gemm_case(32, ch, 32, tile=32, tag=0x1903)
    case["job"].set("a_addr", case["job"].a_addr + 8)
    bad.append(case["job"])
    case = t.gemm_case(32, ch, 32, tile=32, tag=0x1904)
    case["job"].set("a_addr", t.spm_bytes - 64)
    case["job"].set("a_res", 1)
    bad.append(case["job"])
    case = t.gemm_case(32, ch, 32, tile=32, tag=0x1905)
    case["job"].set("in_h", 0)
    bad.append(case["job"])
    src, dst = t.alloc(64), t.alloc(64)
    bad.append(t.copy((src, 0), (dst, 0), 64, tag=0x1906))
    bad.append(tm.Descriptor(opcode=tm.OP_DWCONV, tag=0x1907))
    bad.append(tm.Descriptor(opcode=0x00, tag=0x1908))
    case = t.gemm_case(32, ch, 32, tile=32, tag=0x1909)
    case["job"].set("tile", 257)
    bad.append(case["job"])

    # Float formats: pairing, then sizes of 16-bit inputs and outputs
    case = t.gemm_case(32, ch, 32, tile=32, tag=0x190A, ofmt=tm.INT32)
    for field, value in (("afmt", tm.E4M3), ("bfmt", tm.E5M2), ("ofmt", tm.FP32)):
        case["job"].set(field, value)
    bad.append(case["job"])
    case = t.gemm_case(32, ch, 32, tile=32, tag=0x190B, ofmt=tm.INT32)
    for field, value in (("afmt", tm.BF16), ("bfmt", tm.BF16), ("ofmt", tm.FP32)):
        case["job"].set(field, value)
    bad.append(case["job"])
    case = t.gemm_case(32, ch, 32, tile=32, tag=0x190C, ofmt=tm.INT32)
    for field, value in (("afmt", tm.E4M3), ("bfmt", tm.E4M3), ("ofmt", tm.BF16)):
        case["job"].set(field, value)
    bad.append(case["job"])

    # A resident COPY source that ends 2^28 + 32 KiB past its start, where the
    # product of plane count and stride carries past bit 27
    dst = t.alloc(64)
    bad.append(t.copy((0, 1), (dst, 0), 64, planes=1537, src_line=64, src_plane=0x2AAC0,
                      dst_line=64, dst_plane=64, tag=0x190E))
    expected = [1, 2, 3, 4, 5, 6, 2, 1, 5, 2, 5, 5, 4]
    for d, cause in zip(bad, expected):
        assert t.engine.check(d) == cause, (hex(d.tag), t.engine.check(d), cause)

    # A legal FP8 job is accepted, and a read error on its first A line ends it
    case = t.gemm_case(32, ch, 32, tile=32, tag=0x190D, ofmt=tm.INT32)
    for field, value in (("afmt", tm.E4M3), ("bfmt", tm.E4M3), ("ofmt", tm.FP32)):
        case["job"].set(field, value)
    assert t.engine.check(case["job"]) == 0
    t.error_range(0, "rd", tm.RESP_DECERR, case["job"].a_addr, 16)
    bad.append(case["job"])
    expected.append(tm.CAUSE["RD_DECERR"])

    good = t.gemm_case(64, ch, 64, tile=32, tag=0x1910)
    indices = t.submit(*bad, good["job"])
    t.doorbell()
    for number, cause in enumerate(expected):
        t.wait_irq()
        assert t.last_cause == cause, (number, t.last_cause, cause)
        t.check_ring()
        t.clear_err()
        if number % 2:
            t.skip_resume()
        else:
            t.skip()
            t.rd("STATUS", tm.ST_HALTED, tm.ST_HALTED)
            t.rd("RING_HEAD", t.head)
            t.resume()
    t.wait_irq()
    t.check_ring()
    t.expect(*good["expect"])
    t.finish()

# Read errors that meet a DECERR later in the failing transfer, or one in the
# transfer after it, for each kind of read transfer
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import eltwise_common  # noqa: E402
import tad_model as tm  # noqa: E402

SEED = 4930

LINE = 512


def fail_and_resume(t, job, slverr, decerr, cause):
    """An SLVERR beat at slverr and a DECERR beat at decerr, both taken by
    the engine, end job with cause. RESUME then runs it in full."""
    ranges = [(tm.RESP_SLVERR, slverr), (tm.RESP_DECERR, decerr)]
    if cause == "RD_DECERR":
        ranges.reverse()
    for slot, (resp, addr) in enumerate(ranges):
        t.error_range(slot, "rd", resp, addr, 16, beat=True)
    t.submit(job)
    t.doorbell()
    t.wait_event("rerr", 2, timeout=40000, note="both error beats taken")
    t.wait_irq()
    t.check_ring()
    detail = tm.RESP_DECERR if cause == "RD_DECERR" else tm.RESP_SLVERR
    t.rd("LAST_CAUSE", tm.CAUSE[cause], 0x1F)
    t.rd("ERR_DETAIL", detail, 0xFF, note="the response that gave the cause")
    t.clear_err()
    t.clear_error_ranges()
    t.resume()
    t.wait_irq()
    t.check_ring()


def build(t):
    t.setup(ring_size=128)
    t.memcfg(latency=150, seed=4)
    ch = t.channels

    # A COPY of two planes of two lines is one transfer of four bursts. The
    # SLVERR beat is in the first line, the DECERR beat in the last plane.
    src = t.alloc(4 * 4096)
    t.poke(src, t.garbage(4 * 4096))
    copy = t.copy((src, 0), (t.spm_alloc(4 * LINE), 1), LINE, lines=2, planes=2,
                  src_line=4096, src_plane=2 * 4096, dst_line=LINE, dst_plane=2 * LINE,
                  tag=0x4930)
    fail_and_resume(t, copy, src + 3 * 16, src + 3 * 4096 + 5 * 16, "RD_DECERR")

    # B loaded once and the A band of the tile are two transfers
    case = t.gemm_case(8, ch, 32, tile=8, tag=0x4931)
    job = case["job"]
    fail_and_resume(t, job, job.b_addr + ch * 40 - 16, job.a_addr, "RD_SLVERR")
    t.expect(*case["expect"])

    # A B of two groups loaded once comes as two transfers, the first group
    # ahead of the A band and the second after it
    case = t.gemm_case(8, 2 * ch, 32, tile=8, staging={"b_all": True}, tag=0x4932)
    job = case["job"]
    fail_and_resume(t, job, job.b_addr + ch * 40 - 16, job.b_addr + ch * 40, "RD_SLVERR")
    t.expect(*case["expect"])

    # A whole-group run that streams is one transfer with its parameter block
    case = t.gemm_case(8, 2 * ch, 32, tile=8, tag=0x4933)
    job = case["job"]
    fail_and_resume(t, job, job.b_addr + 16, job.b_addr + ch * 32, "RD_DECERR")
    t.expect(*case["expect"])

    # A run of one pass is one transfer, and the group's parameter block
    # after it another
    case = t.gemm_case(8, ch, 64, tile=8, brun=1, tag=0x4934)
    job = case["job"]
    fail_and_resume(t, job, job.b_addr + (ch - 1) * 64 + 16, job.b_addr + ch * 64, "RD_SLVERR")
    t.expect(*case["expect"])

    # An ELTWISE tile's A band and B band are two transfers
    case = eltwise_common.eltwise_case(t, 4, 6, ch, tm.EW_ADD, tile=2, tag=0x4935)
    job = case["job"]
    band = 2 * 6 * tm.chunk_bytes(ch, tm.INT8)
    fail_and_resume(t, job, job.a_addr + band - 16, job.b_addr, "RD_SLVERR")
    t.expect(*case["expect"])
    t.check_alarms()
    t.finish()

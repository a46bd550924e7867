# Write errors that meet a DECERR later in the failing transfer, and one that
# meets a DECERR of the next transfer
import tad_model as tm

SEED = 4940

LINE = 512


def build(t):
    t.setup()

    # A COPY of two planes of two lines is one transfer of four bursts. The
    # first burst answers SLVERR, the last DECERR.
    src = t.alloc(4 * LINE)
    t.poke(src, t.garbage(4 * LINE))
    spm = t.spm_alloc(4 * LINE)
    t.memcfg(latency=60, seed=5)
    t.run_jobs(t.copy((src, 0), (spm, 1), 4 * LINE, tag=0x4940))
    dst = t.alloc(4 * 4096)
    copy = t.copy((spm, 1), (dst, 0), LINE, lines=2, planes=2, src_line=LINE,
                  src_plane=2 * LINE, dst_line=4096, dst_plane=2 * 4096, tag=0x4941)
    t.memcfg(latency=300, seed=6)
    t.error_range(1, "wr", tm.RESP_DECERR, dst + 3 * 4096, 16)
    t.error_range(0, "wr", tm.RESP_SLVERR, dst, 16)
    t.submit(copy)
    t.doorbell()
    t.wait_event("berr", 2, timeout=40000, note="both error responses taken")
    t.wait_irq()
    t.check_ring()
    t.rd("ERR_DETAIL", tm.RESP_DECERR, 0xFF, note="the DECERR gave the cause")
    t.clear_err()
    t.clear_error_ranges()
    t.resume()
    t.wait_irq()
    t.check_ring()

    # Two C tiles of one burst each are two transfers. The first answers
    # SLVERR and the second DECERR.
    case = t.gemm_case(16, t.channels, 32, a_where="spm", b_where="spm", tile=8, tag=0x4942)
    t.memcfg(latency=60, seed=7)
    t.run_jobs(*case["pre"])
    job = case["job"]
    t.memcfg(latency=300, seed=8)
    t.error_range(0, "wr", tm.RESP_SLVERR, job.c_addr, 16)
    t.error_range(1, "wr", tm.RESP_DECERR, job.c_addr + 8 * job.c_pix, 16)
    t.submit(job)
    t.doorbell()
    t.wait_event("berr", 2, timeout=40000, note="both error responses taken")
    t.wait_irq()
    t.check_ring()
    t.rd("ERR_DETAIL", tm.RESP_SLVERR, 0xFF, note="the next transfer's DECERR does not count")
    t.clear_err()
    t.clear_error_ranges()
    t.resume()
    t.wait_irq()
    t.check_ring()
    t.check_alarms()
    t.expect(dst, 4 * 4096)
    t.expect(*case["expect"])
    t.finish()

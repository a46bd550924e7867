# GEMM jobs whose unused descriptor words hold misaligned or illegal values
import tad_model as tm

SEED = 2314


def run_alone(t, case):
    """The model must accept the job, and the engine must run it in full."""
    assert t.engine.check(case["job"]) == 0, hex(t.engine.check(case["job"]))
    t.run_jobs(*case["pre"], case["job"], *case["post"])
    t.check_alarms()
    t.expect(*case["expect"])


def build(t):
    t.setup()
    ch = t.channels

    # Line strides in DRAM that are not multiples of 16 bytes
    case = t.gemm_case(48, ch, 64, tile=16, tag=0x2301)
    case["job"].set("a_line", 0x18)
    case["job"].set("c_line", 0xFFFFFFF3)
    run_alone(t, case)

    # Resident A and C. Word 14 is a multiple of 16 but not of 32, and word 16
    # would carry C far past the scratchpad if it were used.
    case = t.gemm_case(40, ch, 96, a_where="spm", c_where="spm", tile=40, tag=0x2310)
    case["job"].set("a_line", 0x10)
    case["job"].set("c_line", 0x7FFFFFE0)
    run_alone(t, case)

    # Resident A with word 14 just misaligned, and C in DRAM with word 16 at
    # the top of its range
    case = t.gemm_case(24, 2 * ch + 3, 32, a_where="spm", b_where="spm", tile=8, tag=0x2320)
    case["job"].set("a_line", 0x20 * 3 + 4)
    case["job"].set("c_line", 0xFFFFFFFF)
    run_alone(t, case)

    # Every other field that GEMM does not read, each at a value that would
    # fail a check for a job type that reads it
    case = t.gemm_case(64, ch, 64, tile=32, tag=0x2330)
    job = case["job"]
    job.set("a_line", 0x8)
    job.set("c_line", 0x24)
    job.set("ewop", 7)
    for field in ("in_w", "out_h", "out_w", "kh", "kw", "sh", "sw", "dh", "dw"):
        job.set(field, 0)
    for field in ("pt", "pl", "pb", "pr"):
        job.set(field, 15)
    job.set("padv", 0xA5)
    job.set("ew_sa", 0xFFFF)
    job.set("ew_sb", 0x1234)
    job.set("ew_za", 0x80)
    job.set("ew_zb", 0x7F)
    job.set("ew_sh", 0xFF)
    job.set("cpy_len", 0xFFFFF3)
    job.set("cpy_lines", 0)
    job.set("cpy_planes", 0)
    run_alone(t, case)

    t.finish()

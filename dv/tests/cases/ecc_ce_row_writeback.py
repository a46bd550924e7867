# Every corrected word of a row or DMA read is written back, so a later read corrects nothing
import tad_model as tm

SEED = 4051


def run_quiet(t, d):
    """Runs one job and waits for the head to pass it, with IRQ_STATUS left
    unread: the model raises ALARM.CE when an injection is taken, the engine
    when the word is read."""
    t.submit(d)
    t.doorbell()
    t.act("POLL", tm.CSR["RING_HEAD"], 0xFFFF, t.head, 40000, note="head")


def again(d, tag):
    copy = tm.Descriptor(**d.f)
    copy.set("tag", tag)
    return copy


def check_clean(t, words):
    for addr in words:
        t.spm_peek(addr, expect_code=t.spm_code(addr), note="clean %05x" % addr)


def read_out(t, regions, tag):
    """Copies resident (addr, nbytes) regions out after the alarms and
    counters are cleared: nothing may be corrected again."""
    t.clear_alarms()
    t.clear_counters()
    copies = []
    for number, (addr, nbytes) in enumerate(regions):
        out = t.alloc(nbytes)
        t.poke(out, t.garbage(nbytes))
        copies.append(t.copy((addr, 1), (out, 0), nbytes, tag=tag + number))
        t.expect(out, nbytes)
    t.run_jobs(*copies)
    t.check_alarms()
    t.counter("ECC_CE", 0, 0)
    t.counter("ECC_UE", 0, 0)


def build(t):
    t.setup()
    ch = t.channels

    # one K pass and one channel group, every operand resident, so each A row is read once
    case = t.gemm_case(96, ch, 32, a_where="spm", b_where="spm", c_where="spm", tile=96,
                       tag=0x4d0)
    t.run_jobs(*case["pre"])
    job = case["job"]
    a_dram = case["pre"][0].a_addr

    # a flipped code bit in word 2, then in word 1 of one A row: the first COPY
    # writes the whole row and the second only its first half
    row = job.a_addr + 40 * 32
    source = a_dram + 40 * 32
    t.clear_counters()
    t.inject("spm", row + 16, 66)
    run_quiet(t, t.copy((source, 0), (row, 1), 32, tag=0x4d1))
    t.inject("spm", row + 8, 5)
    run_quiet(t, t.copy((source, 0), (row, 1), 16, dst_line=32, dst_plane=32, tag=0x4d2))
    t.run_jobs(job, *case["post"])
    t.check_alarms()
    t.counter("ECC_CE", 1, 2)
    t.counter("ECC_UE", 0, 0)
    t.expect(*case["expect"])
    check_clean(t, [row + 8, row + 16])
    read_out(t, [(row, 32)], 0x4d3)

    # all four words of an A row and of a weight row
    a_row = job.a_addr + 60 * 32
    b_row = job.b_addr + 3 * 32
    words = [base + 8 * n for base in (a_row, b_row) for n in range(4)]
    for number, addr in enumerate(words):
        t.spm_flip(addr, (17 * number + 3) % 72)
    t.clear_counters()
    t.read_corrects(*words)
    t.run_jobs(again(job, 0x4d4), *[again(d, 0x4d5) for d in case["post"]])
    t.check_alarms()
    t.counter("ECC_CE", 1, 8)
    t.counter("ECC_UE", 0, 0)
    t.expect(*case["expect"])
    check_clean(t, words)
    read_out(t, [(a_row, 32), (b_row, 32)], 0x4d6)

    # both words of a 16-byte DMA read, in each half of a row
    words = [job.a_addr + 70 * 32, job.a_addr + 70 * 32 + 8,
             job.a_addr + 71 * 32 + 16, job.a_addr + 71 * 32 + 24]
    for number, addr in enumerate(words):
        t.spm_flip(addr, (29 * number + 11) % 72)
    out = t.alloc(64)
    t.poke(out, t.garbage(64))
    t.clear_counters()
    t.read_corrects(*words)
    t.run_jobs(t.copy((job.a_addr + 70 * 32, 1), (out, 0), 64, tag=0x4d8))
    t.check_alarms()
    t.counter("ECC_CE", 1, 4)
    t.expect(out, 64)
    check_clean(t, words)
    read_out(t, [(job.a_addr + 70 * 32, 64)], 0x4d9)
    t.finish()

# Jobs with an uncorrectable error in their last rows, or a safety event in
# the hold after their last write response, must fail
import tad_model as tm

SEED = 1616

LATENCIES = [0, 2]
WORDS_FROM_END = [1, 2, 3, 4]
PIXELS_FROM_END = [1, 2, 3]

# Cycles from the write response to the forced event; it is seen one edge later
HOLD_DELAYS = [0, 7, 14]


def fails(t, job, note):
    t.act("NOTE", job.tag, note=note)
    t.run_jobs(job)
    assert t.last_cause == tm.CAUSE["ECC_UE"], (note, t.last_cause)
    t.check_alarms()
    t.clear_alarms()
    t.clear_err()
    t.skip_resume()


def again(job, tag):
    copy = tm.Descriptor(**job.f)
    copy.set("tag", tag)
    return copy


def build(t):
    t.setup()
    ch = t.channels
    m, k = 49, 64
    pixel = tm.chunk_bytes(k, tm.INT8)
    tag = 0xF00

    # DRAM output: the words of the last beats the store reads from the C
    # slot, in a store of one short burst and in one of several bursts
    stores = []
    for pixels in (1, m):
        stored = t.gemm_case(pixels, ch, k, a_where="spm", b_where="spm", tile=pixels, tag=tag)
        t.run_jobs(*stored["pre"])
        stores.append(stored)
        job = stored["job"]
        tile_end = job.c_stg + pixels * job.c_pix
        for latency in LATENCIES:
            t.memcfg(latency=latency, seed=latency + 1)
            for words in WORDS_FROM_END:
                tag += 1
                t.inject("spm", tile_end - 8 * words, 3, 40)
                fails(t, again(job, tag), "C slot of %d pixels, latency %d, word %d from the end"
                      % (pixels, latency, words))

    # resident output: the A words and accumulator values of the last pixels
    t.memcfg(latency=1)
    resident = t.gemm_case(m, ch, k, a_where="spm", b_where="spm", c_where="spm", tile=m,
                           tag=0xF40)
    load_a, load_b = resident["pre"]
    job = resident["job"]
    t.run_jobs(load_b)
    for pixels in PIXELS_FROM_END:
        tag += 1
        t.inject("spm", job.a_addr + (m - pixels) * pixel + pixel - 8, 7, 66)
        t.run_jobs(again(load_a, tag))
        tag += 1
        fails(t, again(job, tag), "A, pixel %d from the end" % pixels)
    t.run_jobs(again(load_a, tag + 1))
    for pixels in PIXELS_FROM_END:
        tag += 2
        t.inject("acc", (m - pixels) | (ch - 1) << 8, 0, 38)
        fails(t, again(job, tag), "accumulator, pixel %d from the end" % pixels)
    t.act("HOLDCOV", note="alarms around the last write response")

    # a residue event forced into the hold after the job's only write response
    single = stores[0]["job"]
    for delay in HOLD_DELAYS:
        tag += 1
        t.clear_counters()
        index, = t.submit(again(single, tag))
        t.act("NOTE", tag, note="residue event %d cycles after the write response" % delay)
        t.doorbell(outcomes={index: tm.CAUSE["RESIDUE"]})
        t.wait_event("bresp", 1, timeout=20000, note="the job's write response")
        if delay:
            t.wait(delay)
        t.fault("acc_alm_residue", mode="ones", cycles=1)
        t.wait_irq()
        t.check_ring()
        t.check_alarms()
        t.counter("RESIDUE", 1, 1)
        t.clear_alarms()
        t.clear_err()
        t.skip_resume()
    t.act("HOLDCOV", note="alarms around the last write response")

    # both jobs without an injection end well
    t.run_jobs(*[again(stored["job"], 0xF7C + number) for number, stored in enumerate(stores)])
    t.run_jobs(again(job, 0xF7F), *resident["post"])
    t.check_alarms()
    for stored in stores:
        t.expect(*stored["expect"])
    t.expect(*resident["expect"])
    t.finish()

# Scratchpad injections re-armed as soon as the previous one has been taken
import tad_model as tm

SEED = 2407

LINE = 64

# Cycles waited between reading ARM back as 0 and the re-arm
DELAYS = (0, 1, 2, 3, 6, 10)


def inj_value(bit):
    return 1 | bit << 8


def load(t, source, line, tag):
    return t.copy((source, 0), (line, 1), LINE, tag=tag)


def source(t):
    address = t.alloc(LINE)
    t.poke(address, t.garbage(LINE))
    return address


def arm(t, word, bit):
    t.wr("INJ_ADDR", word)
    t.wr("INJ_CTRL", inj_value(bit))
    t.rd("INJ_CTRL", inj_value(bit))


def corrected_read(t, line, tag):
    """The line goes back to DRAM through one corrected word."""
    out = t.alloc(LINE)
    t.poke(out, t.garbage(LINE))
    t.clear_counters()
    t.engine.events.append("ce")
    t.run_jobs(t.copy((line, 1), (out, 0), LINE, tag=tag))
    t.check_alarms()
    t.counter("ECC_CE", 1, 1)
    t.counter("ECC_UE", 0, 0)
    t.clear_alarms()
    t.expect(out, LINE)


def build(t):
    t.setup(ring_size=128)
    t.memcfg(latency=60, seed=3)
    line_a = t.spm_alloc(LINE)
    line_b = t.spm_alloc(LINE)
    last_a = line_a + LINE - 8
    tag = 0x2400

    # Same word, re-armed once the poll sees ARM low. The read in between
    # corrects the first flip, and its write-back must leave the new injection armed.
    arm(t, last_a, 6)
    t.submit(load(t, source(t), line_a, tag))
    t.doorbell()
    t.act("POLL", tm.CSR["INJ_CTRL"], 1, 0, 20000, note="first injection taken")
    t.wr("INJ_CTRL", inj_value(45))
    t.rd("INJ_CTRL", inj_value(45))
    t.wait_irq()
    t.check_ring()
    t.rd("INJ_CTRL", inj_value(45))
    corrected_read(t, line_a, tag + 1)
    t.rd("INJ_CTRL", inj_value(45), note="armed after the corrected write-back")
    t.run_jobs(load(t, source(t), line_a, tag + 2))
    t.rd("INJ_CTRL", inj_value(45) & ~1)
    corrected_read(t, line_a, tag + 3)
    tag += 0x10

    # Another word, re-armed a few cycles after the poll
    for number, delay in enumerate(DELAYS):
        word_a = line_a + 8 * (7 - number % 8)
        word_b = line_b + 8 * (number % 8)
        bit_a, bit_b = 3 + 11 * number, 64 + number
        arm(t, word_a, bit_a)
        t.submit(load(t, source(t), line_a, tag))
        t.doorbell()
        t.act("POLL", tm.CSR["INJ_CTRL"], 1, 0, 20000, note="injection taken")
        if delay:
            t.wait(delay)
        t.wr("INJ_ADDR", word_b)
        t.wr("INJ_CTRL", inj_value(bit_b))
        t.rd("INJ_CTRL", inj_value(bit_b))
        t.rd("INJ_ADDR", word_b)
        t.wait_irq()
        t.check_ring()
        t.run_jobs(load(t, source(t), line_b, tag + 1))
        t.rd("INJ_CTRL", inj_value(bit_b) & ~1)
        corrected_read(t, line_a, tag + 2)
        corrected_read(t, line_b, tag + 3)
        tag += 0x10

    # Re-armed on the interrupt of the job that took the injection, with the
    # next load already rung in. That load is fetched and checked after the
    # interrupt, so the re-arm reaches the engine before it writes.
    for same in (False, True):
        line_next = line_a if same else line_b
        word_next = last_a if same else line_b + LINE - 8
        arm(t, last_a, 30)
        first = load(t, source(t), line_a, tag)
        second = load(t, source(t), line_next, tag + 1)
        first.set("irq", 1)
        second.set("irq", 1)
        t.submit(first, second, irq_last=False)
        t.doorbell()
        t.act("WAITIRQ", 20000)
        if not same:
            t.wr("INJ_ADDR", word_next)
        t.wr("INJ_CTRL", inj_value(70))
        t.wait_irq()
        t.check_ring()
        t.rd("INJ_CTRL", inj_value(70) & ~1)
        if not same:
            corrected_read(t, line_a, tag + 2)
        corrected_read(t, line_next, tag + 3)
        tag += 0x10

    t.rd("INJ_CTRL", 0, 1)
    t.check_alarms()
    t.finish()

# Short jobs of the upset campaign, and the run of one upset with its recovery
import os
import re
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from conv_common import conv_case  # noqa: E402
from dw_common import dw_case  # noqa: E402
from eltwise_common import eltwise_case  # noqa: E402

SEED = 7740

# NOTE words that tb_upsets reads from the action list
NOTE_SITE = 0x0B5E7001
NOTE_ARM = 0x0B5E7002
NOTE_OUTPUT = 0x0B5E7003
NOTE_RESUME = 0x0B5E7010
NOTE_RESET = 0x0B5E7011
NOTE_JOINED = 0x0B5E7012
NO_SITE = 0xFFFFFFFF

# Long enough that only the cycle watchdog ends a hang
FOREVER = 0x7FFFFFFF

# Scrub registers, at their fastest rate so the scrub's flops stay live
SCRUB_CTRL, SCRUB_ROW, SCRUB_SWEEPS, SCRUB_UE = 0x058, 0x05C, 0x060, 0x064
SCRUB_FASTEST = 1 | 1 << 16
SCRUB_UE_VALID = 1 << 31

SITE_TABLE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb",
                          "tb_upset_sites.svh")


def gemm_int8(t, tag):
    return t.gemm_case(24, t.channels, 64, tile=8, tag=tag)


def conv_int8_pad(t, tag):
    return conv_case(t, 6, 6, 24, t.channels, pad=(1, 1, 1, 1), tile=3, asigned=0, padv=128,
                     tag=tag)


def gemm_bf16(t, tag):
    return t.gemm_case(16, t.channels, 32, afmt=tm.BF16, ofmt=tm.BF16, tile=8, tag=tag)


def dwconv(t, tag):
    return dw_case(t, 6, 6, t.channels, pad=(1, 1, 1, 1), padv=0xF6, tile=3, tag=tag)


def eltwise(t, tag):
    return eltwise_case(t, 4, 6, t.channels, tm.EW_ADD, sa=300, sb=700, za=0xFD, zb=5, shift=9,
                        ozp=0xFC, tile=2, tag=tag)


JOBS = {
    "gemm_int8": gemm_int8,
    "conv_int8_pad": conv_int8_pad,
    "gemm_bf16": gemm_bf16,
    "dwconv": dwconv,
    "eltwise": eltwise,
}


def site_index(name):
    """Index of a named site in the reproducer table of the testbench."""
    with open(SITE_TABLE) as table:
        for line in table:
            match = re.search(r'(\d+): begin\s*name = "([^"]+)"', line)
            if match and match.group(2) == name:
                return int(match.group(1))
    raise ValueError("site %s is not in %s; run dv/upsets/upsets.py --reproducer-sites"
                     % (name, SITE_TABLE))


def settle(t, note):
    t.act("POLL", tm.CSR["STATUS"], tm.ST_BUSY | tm.ST_ABORTING, 0, FOREVER, note=note)


def scrub_on(t):
    t.wr(SCRUB_CTRL, SCRUB_FASTEST, note="scrub on, INTERVAL 1")


def staging_to_bottom(d):
    """Moves the job's staging regions down to scratchpad address 0. The scrub
    starts at row 0 when it is turned on just before the job, so it then reads
    the rows that hold the job's operands and outputs while the job runs."""
    low = min(getattr(d, part + "_stg") for part in "abc")
    for part in "abc":
        d.set(part + "_stg", getattr(d, part + "_stg") - low)


def beats(region):
    addr, nbytes = region
    first = (addr - tm.DRAM_BASE) // tm.BEAT
    return first, (addr + nbytes - 1 - tm.DRAM_BASE) // tm.BEAT + 1


def build(t, job, site=None, bit=0, delay=0, limit=0):
    """The job with one upset at delay cycles after its doorbell, then the
    recovery that the outcome calls for and a second job. site is a name in
    the reproducer table or an index of the table the testbench is built
    with (None for no upset); limit is the cycle watchdog (0 keeps the
    testbench's own)."""
    if isinstance(site, str):
        site = site_index(site)
    t.setup()
    t.memcfg(latency=40, seed=77)
    t.act("POLL", tm.CSR["STATUS"], tm.ST_STDONE, tm.ST_STDONE, 20000, note="start-up self-test")
    scrub_on(t)
    case = JOBS[job](t, 0x7700)
    if case["pre"] or case["post"]:
        raise ValueError("job %s needs copies; the campaign keeps every tensor in DRAM" % job)
    first = case["job"]
    staging_to_bottom(first)
    size = case["expect"][1]
    second = tm.Descriptor(**dict(first.f, tag=0x7701))
    second.set("c_addr", t.alloc(size))
    t.poke(second.c_addr, t.garbage(size))

    # the job with the upset
    t.act("NOTE", NOTE_SITE, NO_SITE if site is None else site, bit, delay, note="upset site")
    t.act("NOTE", NOTE_ARM, 1, limit, note="armed at the first doorbell")
    t.act("NOTE", NOTE_OUTPUT, *beats(case["expect"]), note="output beats")
    # a fatal engine completes accepted bursts with zero strobes
    t.act("ZEROSTRB", 1)
    t.rd(SCRUB_ROW, 0, 0, note="scrub at the doorbell")
    t.rd(SCRUB_SWEEPS, 0, 0, note="scrub at the doorbell")
    t.submit(first)
    t.doorbell()
    t.act("WAITIRQ", FOREVER)
    settle(t, "job ended")
    t.wait(200)
    for reg in ("STATUS", "ALARM", "LAST_CAUSE", "ERR_INFO", "RING_HEAD", "LAST_JOB", SCRUB_ROW,
                SCRUB_SWEEPS, SCRUB_UE):
        t.rd(reg, 0, 0, note="outcome")
    t.rd("SELFTEST_FIRED", 0, 0, note="outcome decided")
    t.wait(8)
    t.act("ZEROSTRB", 0, 0, 0xFFFFFFFF)

    # a resume after a job error, which runs the failed job again
    t.act("NOTE", NOTE_RESUME, note="resume branch")
    t.wr("IRQ_STATUS", 0x7F, note="clear IRQ_STATUS")
    t.wr("ALARM", 0xFF03, note="clear alarms")
    t.wr(SCRUB_UE, SCRUB_UE_VALID, note="clear the scrub report")
    t.wr("ERR_INFO", tm.ERRI_VALID, note="clear error log")
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_RESUME, note="resume")
    t.wait(50)
    settle(t, "resumed")
    t.submit(second)
    t.doorbell()
    t.act("WAITIRQ", FOREVER)
    settle(t, "second job ended")

    # a reset after a fatal state or a lockstep alarm, and both jobs again
    t.act("NOTE", NOTE_RESET, note="reset branch")
    t.reset()
    t.setup()
    t.memcfg(latency=40, seed=78)
    t.act("POLL", tm.CSR["STATUS"], tm.ST_STDONE, tm.ST_STDONE, 20000, note="start-up self-test")
    scrub_on(t)
    t.submit(first, second)
    t.doorbell()
    t.act("WAITIRQ", FOREVER)
    settle(t, "both jobs ended")
    t.act("NOTE", NOTE_JOINED, note="branches joined")

    # the second job and the first one's output, right in either branch
    t.wait(200)
    t.rd("STATUS", 0, tm.ST_HALTED | tm.ST_FATAL)
    t.rd("LAST_CAUSE", 0, 0x1F)
    t.rd("LAST_JOB", 1 | 0x7701 << 16)
    t.rd("RING_HEAD", 2)
    t.rd("ALARM", 0, 0xFF03)
    t.act("ALARMS", 0, 0)
    t.expect(*case["expect"])
    t.expect(second.c_addr, size)
    t.finish()

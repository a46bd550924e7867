# Upsets of the tad_cmd job sequencer at a chosen event, and the checks after them
import tad_model as tm

# The job state bits
STATE_BITS = [("cmd_state", 0), ("cmd_state", 1), ("cmd_state", 2)]

ST_SETTLED = tm.ST_BUSY | tm.ST_ABORTING

# Flags kept in two flops and voted with the state: an upset changes nothing
# the engine does, raises LOCKSTEP at once and never makes the engine fatal
FLAG_SITES = ("cmd_job_open", "cmd_fetch_owed")


def settle(t, timeout=30000):
    """Waits until no job is fetched, run or aborted; a hang fails here."""
    t.wait(100)
    t.act("POLL", tm.CSR["STATUS"], ST_SETTLED, 0, timeout, note="settled")


def clear_all(t):
    t.wr("IRQ_STATUS", 0x3F, note="clear IRQ_STATUS")
    t.wr("ALARM", 0x7F03, note="clear alarms")
    t.act("ALARMS", 0, 0)
    t.wr("ERR_INFO", tm.ERRI_VALID, note="clear error log")
    t.irq_status = 0
    t.alarm = 0
    t.err_info &= ~(tm.ERRI_VALID | tm.ERRI_OVERFLOW)
    t.err = None


def either_end(t, index, failed_cause, fatal=False):
    """For an upset whose outcome the specification leaves open (a flag that
    no comparator reads can be masked): the job at index either ended well
    or failed with failed_cause and the LOCKSTEP alarm, nothing else was
    raised, and after a resume (or, where the engine may be fatal, a reset of
    the engine alone once the bus is quiet) the job has run in full. The
    model takes the job as a success, which is where both outcomes end."""
    settle(t)
    t.rd_set("LAST_CAUSE", [0, tm.CAUSE[failed_cause]], 0x1F)
    t.rd_set("ERR_INFO", [0, tm.CAUSE[failed_cause], tm.CAUSE["LOCKSTEP"]], 0x1F)
    t.rd("ALARM", 0, 0x7F03 & ~(tm.ALM_UE | tm.ALM_LOCKSTEP), note="no other alarm")
    if not fatal:
        t.rd("STATUS", 0, tm.ST_FATAL)
        clear_all(t)
        t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_RESUME, note="resume")
        settle(t)
    t.act("MEMIDLE")
    return index


def final_checks(t, index, tag):
    t.rd("RING_HEAD", (index + 1) % t.ring_size)
    t.rd("LAST_JOB", index | tag << 16)
    t.rd("LAST_CAUSE", 0, 0x1F)
    t.rd("STATUS", 0, tm.ST_HALTED | tm.ST_FATAL)
    t.rd("ALARM", 0, 0x7F03)
    t.rd("ERR_INFO", 0, tm.ERRI_VALID | tm.ERRI_OVERFLOW)


def fresh(t, number, seed):
    """A reset before every case but the first, so one outcome does not hide
    the next, and the start-up self-test over before the doorbell."""
    if number:
        t.reset()
    t.setup()
    t.memcfg(latency=60, seed=seed)
    t.act("POLL", tm.CSR["STATUS"], tm.ST_STDONE, tm.ST_STDONE, 20000, note="start-up self-test")


def desc_req_cases(t, sites, tag_base):
    """An upset in the first cycle of the descriptor request, and one in the
    cycle of its AR at m_axi. The fetch has begun, so the job is open, and a
    state or voted flag upset must only abort it with LOCKSTEP."""
    number = 0
    for site, bit in sites:
        for point in ("desc_req", "desc_ar"):
            fresh(t, number, 5 + number)
            tag = tag_base + number
            number += 1
            case = t.gemm_case(64, t.channels, 64, tile=64, tag=tag)
            index, = t.submit(case["job"])
            t.act("NOTE", tag, note="%s bit %d at %s" % (site, bit, point))
            t.fault(site, bit, trigger=point)
            if site == "cmd_state" or site in FLAG_SITES:
                t.doorbell(outcomes={index: tm.CAUSE["LOCKSTEP"]})
                t.wait_irq()
                t.fault_off(site)
                t.check_ring()
                t.check_alarms()
                t.rd("STATUS", 0, tm.ST_FATAL)
                t.clear_alarms()
                t.clear_err()
                t.clear_counters()
                t.resume()
                t.wait_irq()
                t.check_ring()
                t.check_alarms()
                t.counter("LOCKSTEP", 0, 0)
            else:
                t.doorbell()
                t.wait(100)
                t.fault_off(site)
                either_end(t, index, "LOCKSTEP")
                final_checks(t, index, tag)
            t.expect(*case["expect"])
    t.finish()


def drain_cases(t, sites, tag_base):
    """Upsets during the drain of a software abort that waits on a slow write
    channel: at its start, 24 cycles in, and in its last cycles once the
    units it waits for are idle. The job keeps the cause ABORT, the LOCKSTEP
    alarm must rise for a state upset, and the engine may become fatal, which
    it must be when the units are already idle. The bus must then be quiet,
    so the engine alone is reset, and the same job runs in full. A voted
    flag upset raises LOCKSTEP, logged ahead of the job's own error, and
    never makes the engine fatal."""
    number = 0
    for site, bit in sites:
        for point, delay in (("aborting", 0), ("aborting", 24), ("drain_idle", 0)):
            fresh(t, number, 9 + number)
            tag = tag_base + number
            number += 1
            case = t.gemm_case(256, t.channels, 32, a_where="spm", b_where="spm", tile=32,
                               tag=tag)
            t.run_jobs(*case["pre"])
            t.memcfg(latency=150, bp_aw=128, bp_w=192, bp_b=128, seed=number)
            index, = t.submit(case["job"])
            t.act("NOTE", tag, note="%s bit %d at %s + %d" % (site, bit, point, delay))
            t.doorbell(outcomes={index: tm.CAUSE["ABORT"]})
            t.wait(1500)
            t.act("MEMBUSY", 2, note="writes outstanding")
            t.fault(site, bit, trigger=point, delay=delay)

            # a fatal engine completes accepted bursts with zero strobes
            t.act("ZEROSTRB", 1)
            t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_ABORT, note="abort")
            t.act("POLL", tm.CSR["STATUS"], tm.ST_HALTED, tm.ST_HALTED, 30000, note="halted")
            t.fault_off(site)
            t.wait(3000)
            t.rd("RING_HEAD", index)
            t.rd("LAST_JOB", index | tag << 16)
            t.rd("LAST_CAUSE", tm.CAUSE["ABORT"], 0x1F)
            t.rd_set("ERR_INFO", [tm.CAUSE["ABORT"], tm.CAUSE["LOCKSTEP"]], 0x1F)
            t.rd("ERR_INFO", tm.ERRI_VALID, tm.ERRI_VALID)
            if site in FLAG_SITES:
                t.rd("ERR_INFO", tm.CAUSE["LOCKSTEP"], 0x1F)
                t.rd("STATUS", 0, tm.ST_FATAL)
            if site == "cmd_state" or site in FLAG_SITES:
                t.rd("ALARM", tm.ALM_UE | tm.ALM_LOCKSTEP, 0x7F03)
            else:
                t.rd("ALARM", 0, 0x7F03 & ~(tm.ALM_UE | tm.ALM_LOCKSTEP), note="no other alarm")
            if site == "cmd_state" and point == "drain_idle":
                t.rd("STATUS", tm.ST_FATAL | tm.ST_DRAINED, tm.ST_FATAL | tm.ST_DRAINED)
            t.rd("STATUS", 0, ST_SETTLED)
            t.act("MEMIDLE")
            t.act("ZEROSTRB", 0, 0, 0xFFFFFFFF)

            t.reset(engine_only=True)
            t.setup()
            t.memcfg(latency=60, seed=number)
            t.run_jobs(*case["pre"], case["job"])
            t.check_alarms()
            t.expect(*case["expect"])
    t.finish()


def report_cases(t, sites, tag_base):
    """Upsets in the cycle in which tad_cmd reports a job end, and in the
    cycle after. The job was decided before, so it ends well. A state or
    voted flag upset with no job open raises LOCKSTEP, logged against the
    new head, and ends no job. The next job then runs in full; after an end
    ready upset it may fail with LOCKSTEP first and run in full on a resume."""
    number = 0
    for site, bit in sites:
        for delay in (0, 1):
            fresh(t, number, 13 + number)
            tag = tag_base + number
            number += 1
            case = t.gemm_case(1, t.channels, 64, a_where="spm", b_where="spm", tile=1, tag=tag)
            t.run_jobs(*case["pre"])
            t.clear_counters()
            index, = t.submit(case["job"])
            t.act("NOTE", tag, note="%s bit %d at report + %d" % (site, bit, delay))
            t.fault(site, bit, trigger="report", delay=delay)
            t.doorbell()
            t.act("WAITIRQ", 20000)
            t.wait(100)
            t.fault_off(site)
            strict = site == "cmd_state" or site in FLAG_SITES
            if strict:
                t.alarm |= tm.ALM_UE | tm.ALM_LOCKSTEP
                t.irq_status |= tm.IRQ_ALARM_UE
                t.err_info = tm.CAUSE["LOCKSTEP"] | tm.ERRI_VALID | t.head << 16
                t.err = ("safety", None, None)
                t.wait_irq()
                t.check_ring()
                t.check_alarms()
                t.counter("LOCKSTEP", 1)
                t.rd("STATUS", 0, tm.ST_FATAL | tm.ST_HALTED | tm.ST_BUSY)
                t.clear_alarms()
                t.clear_err()
                t.clear_counters()
            else:
                settle(t)
                t.rd("RING_HEAD", t.head)
                t.rd("LAST_JOB", t.last_job)
                t.rd("LAST_CAUSE", 0, 0x1F)
                t.rd("ALARM", 0, 0x7F03 & ~(tm.ALM_UE | tm.ALM_LOCKSTEP), note="no other alarm")
                clear_all(t)
            t.expect(*case["expect"])

            # the same job again as the next one, into an output of its own
            size = case["expect"][1]
            second = tm.Descriptor(**dict(case["job"].f, tag=tag | 0x80))
            second.set("c_addr", t.alloc(size))
            t.poke(second.c_addr, t.garbage(size))
            if strict:
                t.run_jobs(second)
                t.check_alarms()
                t.counter("LOCKSTEP", 0, 0)
            else:
                index, = t.submit(second)
                t.doorbell()
                either_end(t, index, "LOCKSTEP")
                final_checks(t, index, tag | 0x80)
            t.expect(second.c_addr, size)
    t.finish()

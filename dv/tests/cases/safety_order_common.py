# Two safety events in one cycle of a job, and the same job again after RESUME
import tad_model as tm


def run(t, case, index, logged, loser, events, sites, together=True, last=True):
    """The job at index has been started with both events armed. The log
    keeps logged alone while ALARM, the counters and the event monitor show
    both. RESUME, the recovery of either cause, then runs the job in full.
    Events one cycle apart (together False) set OVERFLOW instead."""
    counters = [logged, loser]
    entry = tm.CAUSE[logged] | tm.ERRI_VALID | index << 16
    if not together:
        entry |= tm.ERRI_OVERFLOW

    # The alarm raises the interrupt while the job is still being aborted.
    # OVERFLOW is read there, before the job end, which also sets it after
    # a lone safety event, and ABORTING read after it shows the order.
    t.act("WAITIRQ", 100000)
    t.rd("ERR_INFO", entry, 0xFFFF031F, note="ERR_INFO in the abort")
    t.rd("STATUS", tm.ST_ABORTING, tm.ST_ABORTING, note="still aborting")

    t.wait_irq()
    for site in sites:
        t.fault_off(site)
    t.alarm |= tm.CAUSE_ALARMS[loser]
    t.check_ring()
    assert t.last_cause == tm.CAUSE[logged], (logged, t.last_cause)
    t.check_alarms()
    for name in counters:
        t.counter(name, 1, 1)
    t.check_events(1, 1 if together else 0)
    t.rd("STATUS", 0, tm.ST_FATAL)
    t.clear_alarms()
    t.clear_err()

    t.clear_counters()
    t.watch_events(*events)
    t.resume()
    t.wait_irq()
    t.check_ring()
    t.check_alarms()
    for name in counters:
        t.counter(name, 0, 0)
    t.check_events(0, 0)
    if case["post"]:
        t.run_jobs(*case["post"])
    if last:
        t.expect(*case["expect"])
        t.finish()

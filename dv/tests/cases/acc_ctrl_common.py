# Accumulator control upsets: the job fails with an uncorrectable alarm or gives the right output
import tad_model as tm

CAUSES = ["ECC_UE", "RESIDUE", "TRANSPORT", "LOCKSTEP"]

# Rows per tile and K passes per tile of the faulted GEMM
TILE = 128
PASSES = 4


def pass_rows(tile_index, pass_index, offset):
    """ROWS count at which a row offset into that pass has been issued."""
    return (tile_index * PASSES + pass_index) * TILE + offset


def run(t, site, bit, rows_before, tag, mode="upset", cycles=1, trigger=None, m=2 * TILE,
        pre_job=None):
    """Runs one GEMM of PASSES K passes per tile and faults a site once when
    ROWS reaches rows_before (at the next trigger, where one is named). The
    job must either end with an uncorrectable alarm, after which CTRL.RESUME
    runs it again in full, or end as a success with the model's output. A
    silent wrong output fails the memory check, and a hang fails the polls."""
    alarms = 0
    for name in CAUSES:
        alarms |= tm.CAUSE_ALARMS[name]
    t.setup()
    t.memcfg(latency=40, bp_w=32, seed=tag & 0xFF)
    ch = t.channels

    # A and B resident, so every pass issues at full rate
    case = t.gemm_case(m, ch, PASSES * 32, a_where="spm", b_where="spm", tile=TILE, tag=tag)
    t.run_jobs(*case["pre"])
    if pre_job is not None:
        t.run_jobs(pre_job(t))
    t.clear_counters()
    index, = t.submit(case["job"])
    head_after = (index + 1) % t.ring_size
    last_job = index | case["job"].tag << 16
    t.doorbell(outcomes={index: tm.CAUSE["LOCKSTEP"]})
    t.wait_event("counter", rows_before, tm.COUNTERS.index("ROWS"), timeout=40000,
                 note="rows issued")
    t.fault(site, bit, cycles, mode=mode, trigger=trigger)

    # the job ends either way, so IDLE comes after the interrupt
    t.act("WAITIRQ", 100000)
    t.act("POLL", tm.CSR["STATUS"], tm.ST_IDLE, tm.ST_IDLE, 100000, note="job ended")
    t.fault_off(site)
    t.expect(*case["expect"])
    branch = len(t.actions)
    t.act("SKIPIF", tm.CSR["STATUS"], tm.ST_HALTED, 0, 0, note="success branch")

    # alarm branch: the error, then the recovery of the specification
    t.act("NOTE", 1)
    t.rd("RING_HEAD", index)
    t.rd("LAST_JOB", last_job)
    t.rd_set("LAST_CAUSE", [tm.CAUSE[name] for name in CAUSES], 0x1F)
    t.rd_set("ERR_INFO", [tm.CAUSE[name] for name in CAUSES], 0x1F)
    t.rd("ERR_INFO", tm.ERRI_VALID | index << 16, 0xFFFF0100)
    t.rd("STATUS", tm.ST_HALTED, tm.ST_HALTED | tm.ST_FATAL)
    t.rd("ALARM", tm.ALM_UE, tm.ALM_UE)
    t.act("RDNZ", tm.CSR["ALARM"], alarms, note="mechanism")
    t.act("ALARMS", 0, 1)
    t.rd("IRQ_STATUS", tm.IRQ_ERROR | tm.IRQ_ALARM_UE, tm.IRQ_ERROR | tm.IRQ_ALARM_UE | tm.IRQ_DONE)
    t.wr("IRQ_STATUS", tm.IRQ_ERROR | tm.IRQ_ALARM_UE, note="clear IRQ_STATUS")
    t.irq_status = 0
    t.wr("ALARM", 0x7F03, note="clear alarms")
    t.alarm = 0
    t.act("ALARMS", 0, 0)
    t.clear_err()
    t.resume()
    t.wait_irq()
    t.rd("RING_HEAD", head_after)
    t.rd("LAST_JOB", last_job)
    t.rd("LAST_CAUSE", 0, 0x1F)
    t.rd("STATUS", 0, tm.ST_HALTED | tm.ST_FATAL)
    t.rd("ERR_INFO", 0, tm.ERRI_VALID)
    t.check_alarms()
    t.finish()
    skipped = len(t.actions) - branch - 1
    code, args, op, note = t.actions[branch]
    t.actions[branch] = (code, args[:3] + [skipped], op, note)

    # success branch: the first run's own output, with no uncorrectable alarm
    t.act("NOTE", 2)
    t.rd("RING_HEAD", head_after)
    t.rd("LAST_JOB", last_job)
    t.rd("LAST_CAUSE", 0, 0x1F)
    t.rd("STATUS", 0, tm.ST_HALTED | tm.ST_FATAL)
    t.rd("ERR_INFO", 0, tm.ERRI_VALID)
    t.rd("ALARM", 0, tm.ALM_UE)
    t.act("IRQPIN", 1)
    t.rd("IRQ_STATUS", tm.IRQ_DONE, tm.IRQ_DONE | tm.IRQ_ERROR | tm.IRQ_ALARM_UE)
    t.finish()

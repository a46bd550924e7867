# One-cycle upsets of a tad_cmd and two tad_dma_ctrl state bits during a job
import tad_model as tm

SEED = 2401

# Bits of the published state registers that are upset
CMD_STATE_BIT = 0
DMA_STATE_BIT = 0
DMA_WREADY_BIT = 0


def upset_job(t, site, bit, tag, in_burst=False):
    """Upsets one register bit well into a job, or in the middle of a 32-beat
    write burst, which must end with LOCKSTEP and run again in full on resume."""
    ch = t.channels
    case = t.gemm_case(256, 2 * ch, 128, tile=64, tag=tag)
    t.clear_counters()
    index, = t.submit(case["job"])
    t.doorbell(outcomes={index: tm.CAUSE["LOCKSTEP"]})

    # the descriptor is in and loads are running
    if in_burst:
        t.wait_event("wbeat", 9, 32, timeout=100000, note="beat 10 of a 32-beat write")
    else:
        t.wait_event("desc", 1, timeout=20000)
        t.wait(400)
        t.act("MEMBUSY", 3, note="transfers running")
    t.fault(site, bit)
    t.wait_irq()
    t.check_ring()
    t.check_alarms()
    t.counter("LOCKSTEP", 1)
    t.rd("STATUS", 0, tm.ST_FATAL)
    t.clear_alarms()
    t.clear_err()

    # the failed descriptor runs again and is checked in full
    t.clear_counters()
    t.resume()
    t.wait_irq()
    t.check_ring()
    t.check_alarms()
    t.counter("LOCKSTEP", 0, 0)
    t.expect(*case["expect"])


def build(t):
    t.setup()
    t.memcfg(latency=60, bp_w=32, bp_r=32, seed=5)
    upset_job(t, "cmd_state", CMD_STATE_BIT, 0x2410)
    upset_job(t, "dma_state", DMA_STATE_BIT, 0x2420)
    upset_job(t, "dma_wready", DMA_WREADY_BIT, 0x2421, in_burst=True)
    t.finish()

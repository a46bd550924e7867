# A blinded DMA check holds the self-test to its 2,048-cycle limit, then the lockstep step ends it
import tad_model as tm

SEED = 2058

# Steps of a self-test whose DMA check stays silent (interface, Self-test),
# from the cycle that takes the CTRL.SELFTEST write to the rise of irq, with
# only STDONE enabled. The end is fixed, so the window is one cycle wide.
START = 3
LIMIT = 2048
SETTLE = 9
END = START + LIMIT + 1 + SETTLE + 1 + SETTLE + 1 + 1


def build(t):
    t.setup()
    t.act("POLL", tm.CSR["STATUS"], tm.ST_STDONE, tm.ST_STDONE, 20000, note="start-up self-test")
    t.rd("STATUS", tm.ST_STPASS, tm.ST_STPASS)

    for site, bit in (("st_blind_dma_rd", tm.FIRED["DMA_RD"]), ("st_blind_dma", tm.FIRED["DMA_WR"])):
        t.fault(site, mode="zeros", cycles=0, note="blind one DMA check copy")
        t.wr("IRQ_ENABLE", tm.IRQ_STDONE)
        t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_SELFTEST, note="self-test")
        t.act("STWAIT", 3 | END << 16, tm.ST_STDONE, tm.ST_STDONE, END,
              note="self-test end at the limit")

        # let a late end finish before the checks, so the failure stays this one
        t.act("STWAIT", 3, tm.ST_STDONE, tm.ST_STDONE, 5000, note="self-test ended")
        t.fault_off(site)
        t.rd("IRQ_STATUS", tm.IRQ_STDONE | tm.IRQ_ALARM_UE)
        t.wr("IRQ_STATUS", tm.IRQ_STDONE | tm.IRQ_ALARM_UE, note="clear IRQ_STATUS")
        t.wr("IRQ_ENABLE", t.irq_enable)
        t.rd("STATUS", tm.ST_STDONE, tm.ST_STDONE | tm.ST_STPASS | tm.ST_HALTED | tm.ST_FATAL)
        t.rd("SELFTEST_FIRED", tm.FIRED_REACHED & ~bit)
        t.alarm |= tm.ALM_UE | tm.ALM_SELFTEST
        t.check_alarms()
        t.clear_alarms()
    t.finish()

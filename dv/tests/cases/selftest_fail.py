# One checker blinded from the testbench: the self-test must report failure
import tad_model as tm

SEED = 2602

# Fired bits of a passing self-test, and the bit of the blinded checker
FIRED_ALL = 0xFFFFFFFF
BLIND_BIT = 0
SELFTEST_FIRED = 0x048


def start(t):
    """Runs the self-test from CTRL; a failing run may raise irq through
    ALARM_UE first, so STATUS is polled."""
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_SELFTEST, note="self-test")
    t.act("STWAIT", 1, tm.ST_STDONE, tm.ST_STDONE, 100000, note="self-test from CTRL")
    t.rd("IRQ_STATUS", tm.IRQ_STDONE, tm.IRQ_STDONE)
    t.wr("IRQ_STATUS", tm.IRQ_STDONE, note="clear STDONE")


def build(t):
    t.setup()
    t.act("POLL", tm.CSR["STATUS"], tm.ST_STDONE, tm.ST_STDONE, 100000, note="start-up self-test")
    t.rd("STATUS", tm.ST_STPASS, tm.ST_STPASS)

    # the blinded run fails and raises alarm_ue
    t.fault("st_blind", mode="zeros", cycles=0, note="blind one checker")
    start(t)
    t.fault_off("st_blind")
    t.rd("STATUS", tm.ST_STDONE, tm.ST_STDONE | tm.ST_STPASS)
    t.rd(SELFTEST_FIRED, FIRED_ALL & ~(1 << BLIND_BIT), note="SELFTEST_FIRED")
    t.alarm |= tm.ALM_UE | tm.ALM_SELFTEST
    t.check_alarms()
    t.rd("IRQ_STATUS", tm.IRQ_ALARM_UE, tm.IRQ_ALARM_UE)
    t.wr("IRQ_STATUS", tm.IRQ_ALARM_UE, note="clear IRQ_STATUS")
    t.clear_alarms()

    # with the checker back the self-test passes, and a job runs in full
    start(t)
    t.rd("STATUS", tm.ST_STDONE | tm.ST_STPASS, tm.ST_STDONE | tm.ST_STPASS)
    t.rd(SELFTEST_FIRED, FIRED_ALL, note="SELFTEST_FIRED")
    t.check_alarms()
    t.memcfg(latency=40)
    case = t.gemm_case(128, t.channels, 96, tile=64, tag=0x2620)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])
    t.finish()

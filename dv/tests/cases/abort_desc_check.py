# CTRL.ABORT written in each cycle of the descriptor check of an illegal opcode
import tad_model as tm

SEED = 4700

# Every field but the opcode is zero, so each of the check's products takes
# one cycle and the check reports 29 cycles after the last descriptor beat.
REPORT = 29

# The interface gives no count of cycles from the CSR write handshake to the
# engine, so the offsets that an abort of up to that many cycles could push
# past the report accept either cause. Offsets are of the handshake from the
# last descriptor beat; those below zero fall within the fetch.
UNSURE = 3
OFFSETS = range(-6, REPORT + 5)


def build(t):
    t.setup()
    t.memcfg(latency=40, seed=7)
    ch = t.channels
    tag = 0x4700
    for offset in OFFSETS:
        tag += 1
        index, = t.submit(tm.Descriptor(opcode=0x09, tag=tag))
        causes = []
        if offset <= REPORT:
            causes.append(tm.CAUSE["ABORT"])
        if offset > REPORT - UNSURE:
            causes.append(tm.CAUSE["OPCODE"])
        t.doorbell(outcomes={index: causes[0]})
        t.act("WRAT", offset, tm.CSR["CTRL"], tm.CTRL_ENABLE | tm.CTRL_ABORT,
              note="abort at %d" % offset)
        t.act("WAITIRQ", 20000)
        t.act("POLL", tm.CSR["STATUS"], tm.ST_HALTED | tm.ST_ABORTING, tm.ST_HALTED, 20000,
              note="halted")
        t.rd("STATUS", 0, tm.ST_FATAL | tm.ST_BUSY)
        t.rd("RING_HEAD", index)
        t.rd("LAST_JOB", index | tag << 16)
        t.rd_set("LAST_CAUSE", causes, 0x1F)
        t.rd_set("ERR_INFO", causes, 0x1F)
        t.rd("ERR_INFO", tm.ERRI_VALID | index << 16, 0xFFFF0300)
        t.rd("IRQ_STATUS", tm.IRQ_ERROR, 0x3F)
        t.wr("IRQ_STATUS", tm.IRQ_ERROR, note="clear IRQ_STATUS")
        t.irq_status = 0

        # ERR_ADDR is zero after an abort and the descriptor's address after OPCODE
        branch = len(t.actions)
        t.act("SKIPIF", tm.CSR["LAST_CAUSE"], 0x1F, tm.CAUSE["OPCODE"], 0, note="OPCODE")
        t.rd("ERR_ADDR_LO", 0)
        t.rd("ERR_ADDR_HI", 0, 0xFF)
        t.act("SKIPIF", tm.CSR["LAST_CAUSE"], 0, 0, 2, note="past the OPCODE reads")
        skipped = len(t.actions) - branch - 1
        code, args, op, note = t.actions[branch]
        t.actions[branch] = (code, args[:3] + [skipped], op, note)
        address = t.desc_addr(index)
        t.rd("ERR_ADDR_LO", address & 0xFFFFFFFF)
        t.rd("ERR_ADDR_HI", (address >> 32) & 0xFF, 0xFF)

        t.clear_err()
        t.skip_resume()
        t.rd("STATUS", 0, tm.ST_HALTED)

    # the slot counts were cleared by every abort, so a job with streamed
    # operands runs in full
    t.rd("ALARM", 0, 0x7F03)
    case = t.gemm_case(64, ch, 96, tile=32, tag=0x47FF)
    index, = t.submit(case["job"])
    t.doorbell()
    t.act("WAITIRQ", 100000)
    t.act("POLL", tm.CSR["RING_HEAD"], 0xFFFF, t.head, 100000, note="head")
    t.rd("LAST_JOB", index | 0x47FF << 16)
    t.rd("LAST_CAUSE", 0, 0x1F)
    t.rd("IRQ_STATUS", tm.IRQ_DONE, 0x3F)
    t.rd("STATUS", 0, tm.ST_HALTED | tm.ST_FATAL)
    t.check_alarms()
    t.expect(*case["expect"])
    t.finish()

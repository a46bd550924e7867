# Doorbell writes while a descriptor fetch is outstanding

SEED = 1717


def build(t):
    t.setup()
    t.memcfg(latency=150)
    ch = t.channels
    cases = [t.gemm_case(48, ch, 64, tile=48, tag=0x1700 + i) for i in range(4)]
    t.submit(*[case["job"] for case in cases])
    t.act("DOORBELL", 1)
    t.act("WAITARID", 1, 2000)
    t.act("DOORBELL", 2)
    t.act("DESCOUT")
    t.act("WAITARID", 1, 4000)
    t.act("DOORBELL", 3)
    t.act("DOORBELL", 4)
    t.advance()
    t.wait_irq()
    t.check_ring()
    for case in cases:
        t.expect(*case["expect"])
    t.finish()

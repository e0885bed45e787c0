"""Transmit unit tests against the TLP model."""
import random

import cocotb
from cocotb.clock import Clock

from tx_model import (CPL, INTX_ASSERT, INTX_DEASSERT, MSG_GATHER, MSG_TO_ROOT, NP, P, PM_PME,
                      PME_TO_ACK, Harness, build, build_intx, build_local, build_message)

PH, PD, NPH, NPD, CPLH, CPLD = range(6)


async def start(dut, **kwargs):
    dut.i_rst_n.value = 0
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())
    h = Harness(dut, seed=int(cocotb.RANDOM_SEED), **kwargs)
    await h.reset()
    return h


def random_tlp(h, uid, vcs=(0, 1), classes=(P, NP, CPL), small=False):
    rng = h.rng
    cls = rng.choice(classes)
    vc = rng.choice(vcs)
    src = rng.randrange(16)
    if cls == NP:
        return build(uid, vc, NP, src, rng=rng)
    size = 1 if small else rng.choice([1, 4, 16, 32, 64])
    return build(uid, vc, cls, src, size, ro=(cls == CPL and rng.random() < 0.2), rng=rng)


@cocotb.test()
async def mixed_traffic(dut):
    """Random classes, VCs and sizes under backpressure and slow credits, with a reset in the middle."""
    h = await start(dut)
    uid = 1
    for phase in range(2):
        h.tx_ready_prob = 0.6
        for vc in range(2):
            for kind in range(6):
                h.set_limit(vc, kind, 40 if kind % 2 == 0 else 200)

        def feed(hh):
            nonlocal uid
            if hh.cycle % 16 == 0:
                for vc in range(2):
                    for kind in range(6):
                        hh.grant(vc, kind, 3 if kind % 2 == 0 else 20)
            if sum(len(q) for q in hh.pending) < 8 and uid < 700 * (phase + 1):
                hh.push(random_tlp(hh, uid))
                uid += 1

        h.hooks = [feed]
        if phase == 0:
            await h.run(1500)
            dut._log.info("phase 0: %d TLPs out, %d beats; reset in mid-traffic", len(h.sent), h.beats)
            await h.reset()
            continue
        await h.run(3000)
        h.hooks = []
        h.open_credits()
        await h.drain()
        dut._log.info("phase 1: %d TLPs out in %d beats, %d with two starts",
                      len(h.sent), h.beats, h.two_start_beats)
        assert h.stat_tlps == len(h.sent), "statistics disagree with the TLPs seen"


@cocotb.test()
async def packing_two_per_beat(dut):
    """One-cell TLPs behind backpressure come out two starts to a beat."""
    h = await start(dut)
    h.open_credits()
    h.tx_ready_prob = 0.3
    for uid in range(1, 201):
        h.push(build(uid, uid % 2, P, 2, 1, rng=h.rng))
    await h.drain()
    dut._log.info("%d TLPs in %d beats, %d beats with two starts", len(h.sent), h.beats,
                  h.two_start_beats)
    assert h.two_start_beats > 50, "too few beats carry two TLPs"


@cocotb.test()
async def credit_throttle_per_type(dut):
    """Zero NP header credits stop only reads; a data limit lets exactly the writes it covers pass."""
    h = await start(dut)
    h.open_credits()
    h.hooks = []
    for vc in range(2):
        for kind in range(6):
            h.set_limit(vc, kind, 100 if kind % 2 == 0 else 1800)
        h.set_limit(vc, NPH, 0)
    uid = 1
    for i in range(60):
        for cls in (NP, P, CPL):
            h.push(build(uid, i % 2, cls, 5, 4 if cls != NP else 0, rng=h.rng))
            uid += 1
    await h.run(1500)
    left = {cls: sum(1 for t in h.sent if t.cls == cls) for cls in (P, NP, CPL)}
    dut._log.info("with no NP header credits: %s left", left)
    assert left[NP] == 0 and left[P] == 60 and left[CPL] == 60
    for vc in range(2):
        h.set_limit(vc, NPH, 100)
    await h.drain()
    dut._log.info("NP credits returned: all %d TLPs out", len(h.sent))

    # Posted data credits for exactly five 16-dword writes on VC1
    h.set_limit(1, PD, h.consumed[1][PD] + 5 * 4)
    for i in range(10):
        h.push(build(uid, 1, P, 6, 16, rng=h.rng))
        uid += 1
    await h.run(600)
    passed = sum(1 for t in h.sent[-10:] if t.vc == 1 and t.cls == P and len(t.dwords) == 20)
    dut._log.info("five writes' worth of data credits let %d writes out", passed)
    assert passed == 5
    h.set_limit(1, PD, h.consumed[1][PD] + 1000)
    await h.drain()
    h.finish()


@cocotb.test()
async def infinite_credits(dut):
    """Infinite credit types pass with zero limits, finite ones still gate."""
    h = await start(dut)
    h.inf = [[True] * 6 for _ in range(2)]
    for i in range(1, 301):
        h.push(random_tlp(h, i))
    await h.drain()
    dut._log.info("all credits infinite at limit zero: %d TLPs out", len(h.sent))
    h.inf[0][CPLD] = False
    h.set_limit(0, CPLD, h.consumed[0][CPLD])
    for i in range(301, 311):
        h.push(build(i, 0, CPL, 1, 8, rng=h.rng))
    await h.run(300)
    assert not any(t.uid > 300 for t in h.sent), "completion passed with no data credits"
    h.set_limit(0, CPLD, h.consumed[0][CPLD] + 100)
    await h.drain()
    h.finish()


@cocotb.test()
async def write_burst_then_read(dut):
    """Sixteen 256-byte writes then a read and a completion, with posted credits throttled."""
    h = await start(dut)
    h.open_credits()
    h.hooks = []
    for vc in range(2):
        for kind in range(6):
            h.set_limit(vc, kind, 100 if kind % 2 == 0 else 1800)
    h.set_limit(0, PH, 1)

    def trickle(hh):
        if hh.cycle % 25 == 0:
            hh.set_limit(0, PH, hh.limit[0][PH] + 1)

    h.hooks = [trickle]
    for i in range(16):
        h.push(build(100 + i, 0, P, 4, 64, rng=h.rng))
    h.push(build(200, 0, NP, 4, rng=h.rng))
    h.push(build(201, 0, CPL, 4, 16, rng=h.rng))
    await h.drain()
    order = [t.uid for t in h.sent]
    dut._log.info("leaving order: %s", order)
    assert order.index(200) > order.index(115) and order.index(201) > order.index(115)
    h.finish()


@cocotb.test()
async def np_starved_posted_flood(dut):
    """NP credits held at zero while 4,200 posted TLPs pass, then every read completes."""
    h = await start(dut)
    h.open_credits()
    h.hooks = []
    for vc in range(2):
        for kind in range(6):
            h.set_limit(vc, kind, 100 if kind % 2 == 0 else 1800)
        h.set_limit(vc, NPH, 0)

    def top_up(hh):
        for kind in (PH, PD, CPLH, CPLD):
            hh.grant(0, kind, 4000)

    h.hooks = [top_up]
    uid = 1
    reads = []
    for i in range(4200):
        if i % 150 == 0:
            h.push(build(uid, 0, NP, 7, rng=h.rng))
            reads.append(uid)
            uid += 1
        h.push(build(uid, 0, P, 7, 1, rng=h.rng))
        uid += 1
    while sum(1 for t in h.sent if t.cls == P) < 4200:
        await h.step()
        assert h.cycle < 20000, "watchdog: posted flood stalled"
        if h.cycle % 1000 == 0:
            dut._log.info("cycle %d: %d posted out", h.cycle, len(h.sent))
    assert not any(t.cls == NP for t in h.sent)
    dut._log.info("4200 posted out, %d reads waiting; returning NP credits", len(reads))
    h.set_limit(0, NPH, 100)
    await h.drain()
    h.finish()


@cocotb.test()
async def ro_completion_passes(dut):
    """A completion with RO passes writes stuck on posted credits; one without RO waits."""
    h = await start(dut)
    for vc in range(2):
        for kind in range(6):
            h.set_limit(vc, kind, 100 if kind % 2 == 0 else 1800)
    h.set_limit(0, PH, 0)
    for i in range(4):
        h.push(build(10 + i, 0, P, 2, 8, rng=h.rng))
    h.push(build(20, 0, CPL, 2, 4, ro=True, rng=h.rng))
    h.push(build(21, 0, CPL, 2, 4, rng=h.rng))
    h.push(build(22, 0, NP, 2, rng=h.rng))
    await h.run(300)
    out = [t.uid for t in h.sent]
    dut._log.info("with posted credits at zero: %s left", out)
    assert out == [20], "only the RO completion may pass the stuck writes"
    h.set_limit(0, PH, 100)
    await h.drain()
    h.finish()


@cocotb.test()
async def intx_collapse_upstream(dut):
    """INTx from several ports collapse on the upstream port in leaving order."""
    h = await start(dut, port_id=0, upstream=0)
    h.open_credits()
    rng = h.rng
    uid = 1
    # Ports 3 and 7 both land on INTD; port 3 is behind a write burst
    h.push(build_intx(uid, 0, 3, 0, True))
    uid += 1
    for _ in range(12):
        h.push(build(uid, 0, P, 3, 32, rng=rng))
        uid += 1
    h.push(build_intx(uid, 0, 7, 0, True))
    uid += 1
    h.push(build_intx(uid, 0, 3, 0, False))
    uid += 1
    h.push(build_intx(uid, 0, 7, 0, False))
    uid += 1
    for _ in range(300):
        if rng.random() < 0.5:
            h.push(build_intx(uid, 0, rng.choice([1, 3, 7, 12]), rng.randrange(4), rng.random() < 0.5))
        else:
            h.push(build(uid, 0, P, rng.randrange(16), rng.choice([1, 8]), rng=rng))
        uid += 1
    h.tx_ready_prob = 0.7
    await h.drain()
    messages = sum(1 for t in h.sent if t.intx is not None)
    dut._log.info("%d INTx messages left of %d queued", messages,
                  sum(1 for t in h.expected.values() if t.intx is not None))
    assert h.drops == 0, "collapsed INTx messages must not count as drops"
    h.finish()


@cocotb.test()
async def intx_passes_downstream(dut):
    """On a port that is not upstream, INTx messages leave unchanged."""
    h = await start(dut, port_id=5, upstream=0)
    h.open_credits()
    for i in range(1, 41):
        h.push(build_intx(i, 0, i % 16, i % 4, i % 3 == 0))
    await h.drain()
    assert len(h.sent) == 40
    h.finish()


@cocotb.test()
async def local_priority(dut):
    """Local TLPs go at the next TLP boundary, ahead of a queued backlog, and wait for credits."""
    h = await start(dut)
    h.open_credits()
    h.tx_ready_prob = 0.0
    for i in range(1, 41):
        h.push(build(i, i % 2, P, 1, 64, rng=h.rng))
    await h.run(200)
    h.push_local("cfg", build_local(1000, P, 3))
    h.push_local("cong", build_local(1001, P, 3))
    await h.run(5)
    h.tx_ready_prob = 1.0
    await h.drain()
    positions = {u: h.local_sent_at[u] for u in (1000, 1001)}
    dut._log.info("local TLPs left as TLP number %s of %d", positions, len(h.sent))
    # TLPs already picked into the 32-cell read window and the job stage leave first
    assert max(positions.values()) <= 8, "local TLPs waited behind the backlog"

    # A local completion without credits waits while queued writes go on
    h.inf[0][CPLH] = False
    h.hooks = []
    h.set_limit(0, CPLH, h.consumed[0][CPLH])
    h.push_local("cfg", build_local(1002, CPL, 3))
    for i in range(41, 61):
        h.push(build(i, 0, P, 1, 4, rng=h.rng))
    await h.run(200)
    assert 1002 not in h.sent_uids and sum(1 for t in h.sent if 41 <= t.uid <= 60) == 20
    h.open_credits()
    await h.drain()
    h.finish()


@cocotb.test()
async def vc_weights(dut):
    """Weighted round robin between VCs follows the weights when both are busy."""
    h = await start(dut)
    h.open_credits()
    h.weights = [3, 1]
    uid = 1
    for _ in range(600):
        for vc in (0, 1):
            h.push(build(uid, vc, P, 1, 1, rng=h.rng))
            uid += 1
    h.tx_ready_prob = 0.5
    await h.run(400)
    window = h.sent[50:250]
    share = sum(1 for t in window if t.vc == 0) / len(window)
    dut._log.info("weights 3:1, VC0 share %.2f over %d TLPs", share, len(window))
    assert 0.70 <= share <= 0.80
    await h.drain()
    h.finish()


@cocotb.test()
async def link_down_and_up(dut):
    """A link fall discards the queues and later arrivals, returns NP requests for UR, and starts credits again."""
    h = await start(dut)
    rng = h.rng
    for vc in range(2):
        for kind in range(6):
            h.set_limit(vc, kind, 100 if kind % 2 == 0 else 1800)
        h.set_limit(vc, PH, 0)
        h.set_limit(vc, NPH, 0)
    h.ur_ready_prob = 0.3
    uid = 1
    for i in range(30):
        h.push(random_tlp(h, uid))
        uid += 1
    await h.run(150)
    dut._log.info("%d TLPs out before the fall, %d queued", len(h.sent), len(h.queued_uids()))

    # Fall with the queues full, and keep sending while down
    h.link_up = False
    for uid_x in h.expected:
        if uid_x not in h.sent_uids:
            h.discardable.add(uid_x)
    for i in range(12):
        tlp = random_tlp(h, uid)
        h.push(tlp)
        h.discardable.add(uid)
        uid += 1
    h.push_local("cong", build_local(5000, P, 2))
    h.discardable.add(5000)
    await h.run(300)
    depth = int(dut.o_depth.value)
    assert depth == 0, f"cells still held while the link is down: {depth:#x}"

    # Rise with new credit limits; the consumed counts start from zero
    h.link_up = True
    h.consumed = [[0] * 6 for _ in range(2)]
    h.limit = [[0] * 6 for _ in range(2)]
    await h.run(2)
    h.open_credits()
    h.posted_done = [0, 0]
    for i in range(100):
        h.push(random_tlp(h, uid))
        uid += 1
    await h.drain()
    lost = h.check_discards()
    dut._log.info("%d TLPs discarded, %d UR entries, %d TLPs out after the rise", lost, len(h.ur),
                  sum(1 for t in h.sent if t.uid > 42))

    # A one-cycle flap with traffic in flight
    for i in range(40):
        h.push(random_tlp(h, uid))
        uid += 1
    await h.run(20)
    h.link_up = False
    for uid_x in h.expected:
        if uid_x not in h.sent_uids:
            h.discardable.add(uid_x)
    await h.step(drive=False)
    h.link_up = True
    h.consumed = [[0] * 6 for _ in range(2)]
    h.limit = [[0] * 6 for _ in range(2)]
    await h.run(400)
    await h.drain()
    lost = h.check_discards()
    dut._log.info("after a one-cycle flap: %d TLPs discarded in all", lost)
    h.finish()


@cocotb.test()
async def throughput(dut):
    """Sustained rate of 256-byte writes and of one-cell TLPs with open credits and no backpressure."""
    h = await start(dut)
    h.inf = [[True] * 6 for _ in range(2)]
    for uid in range(1, 401):
        h.push(build(uid, 0, P, 1, 64, rng=h.rng))
    await h.run(100)
    first = len(h.sent)
    await h.run(400)
    rate = (len(h.sent) - first) / 400
    dut._log.info("256-byte writes: %.3f TLPs a cycle, %.1f bytes a cycle (line rate needs 0.281)",
                  rate, rate * 272)
    await h.drain()
    assert rate >= 0.281, "256-byte writes below line rate"

    base = len(h.sent)
    for uid in range(1001, 3001):
        h.push(build(uid, uid % 2, NP, 1, rng=h.rng))
    await h.run(100)
    first = len(h.sent)
    await h.run(400)
    rate = (len(h.sent) - first) / 400
    dut._log.info("one-cell reads: %.3f TLPs a cycle", rate)
    assert rate >= 1.9, "one-cell TLPs below two a cycle"
    await h.drain()
    assert len(h.sent) - base == 2000
    h.finish()


@cocotb.test()
async def bank_waits_keep_release_order(dut):
    """Writes held back as by busy banks never let a completion pass a posted TLP released before it."""
    h = await start(dut)
    h.open_credits()
    h.tx_ready_prob = 0.7
    h.stall_prob = 0.4
    h.stall_burst = 0.05
    uid = 1
    for _ in range(600):
        if h.rng.random() < 0.4:
            h.push(build(uid, 0, P, 5, 64, rng=h.rng))
        else:
            h.push(build(uid, 0, CPL, 5, 4, rng=h.rng))
        uid += 1
    await h.drain()
    completions = sum(1 for t in h.sent if t.cls == CPL)
    dut._log.info("%d TLPs out (%d completions), cell ready low in %d of %d cycles",
                  len(h.sent), completions, h.not_ready_cycles, h.cycle)
    assert len(h.sent) == uid - 1
    assert h.not_ready_cycles > 0, "cell ready never went low"
    h.finish()


@cocotb.test()
async def bank_waits_mixed_traffic(dut):
    """Random traffic on both VCs with writes held back and slow credits."""
    h = await start(dut)
    h.tx_ready_prob = 0.6
    h.stall_prob = 0.3
    h.stall_burst = 0.03
    for vc in range(2):
        for kind in range(6):
            h.set_limit(vc, kind, 40 if kind % 2 == 0 else 200)
    uid = 1

    def feed(hh):
        nonlocal uid
        if hh.cycle % 16 == 0:
            for vc in range(2):
                for kind in range(6):
                    hh.grant(vc, kind, 3 if kind % 2 == 0 else 20)
        if sum(len(q) for q in hh.pending) < 8 and uid < 1000:
            hh.push(random_tlp(hh, uid))
            uid += 1

    h.hooks = [feed]
    await h.run(3000)
    h.hooks = []
    h.open_credits()
    await h.drain()
    dut._log.info("%d TLPs out, cell ready low in %d of %d cycles", len(h.sent),
                  h.not_ready_cycles, h.cycle)
    h.finish()


@cocotb.test()
async def intx_deassert_without_change(dut):
    """Deasserts that leave the collapsed wire as it is are dropped; the one that lowers it leaves."""
    h = await start(dut, port_id=0, upstream=0)
    h.open_credits()
    # Ports 3 and 7 pin A and port 2 pin B all land on INTD after the swizzle
    steps = [
        (3, 0, False),  # never asserted: dropped
        (3, 0, True),   # raises INTD
        (3, 0, True),   # already asserted: dropped
        (7, 0, True),   # INTD already high: dropped
        (3, 0, False),  # port 7 still holds INTD: dropped
        (3, 0, False),  # already deasserted: dropped
        (2, 1, False),  # never asserted: dropped
        (7, 0, False),  # lowers INTD
        (7, 0, False),  # already deasserted: dropped
    ]
    uid = 1
    for src, pin, level in steps:
        h.push(build(uid, 0, P, src, 8, rng=h.rng))
        uid += 1
        h.push(build_intx(uid, 0, src, pin, level))
        uid += 1
    await h.drain()
    want = [INTX_ASSERT + 3, INTX_DEASSERT + 3]
    dut._log.info("INTx codes out: %s", [hex(c) for c in h.intx_out])
    assert h.intx_out == want, f"INTx messages out {h.intx_out}, want {want}"
    assert h.drops == 0, "dropped INTx messages must not count as drops"
    h.finish()


@cocotb.test()
async def intx_link_down_deasserts(dut):
    """A downstream port's four Deasserts after its link falls lower only the wires it held alone."""
    h = await start(dut, port_id=0, upstream=0)
    for vc in range(2):
        for kind in range(6):
            h.set_limit(vc, kind, 100 if kind % 2 == 0 else 1800)
    uid = 1
    # Port 6 raises pins A and C (INTC and INTA after the swizzle), port 2 raises pin A (INTC)
    for src, pin in ((6, 0), (6, 2), (2, 0)):
        h.push(build_intx(uid, 0, src, pin, True))
        uid += 1
    await h.drain()
    # Port 6 writes, then its link falls and the four Deasserts follow its last TLP
    h.set_limit(0, 0, h.consumed[0][0])

    def trickle(hh):
        if hh.cycle % 9 == 0:
            hh.set_limit(0, 0, hh.limit[0][0] + 1)

    h.hooks = [trickle]
    writes = []
    for _ in range(10):
        h.push(build(uid, 0, P, 6, 32, rng=h.rng))
        writes.append(uid)
        uid += 1
    deasserts = []
    for pin in range(4):
        h.push(build_intx(uid, 0, 6, pin, False))
        deasserts.append(uid)
        uid += 1
    await h.drain()
    order = [t.uid for t in h.sent]
    assert max(order.index(w) for w in writes) < order.index(deasserts[2]), \
        "a Deassert passed the writes queued ahead of it"
    # Port 2 still holds INTC, so only INTA falls now
    assert h.intx_out == [INTX_ASSERT + 2, INTX_ASSERT + 0, INTX_DEASSERT + 0], \
        f"INTx codes out {[hex(c) for c in h.intx_out]}"
    h.hooks = []
    h.open_credits()
    h.push(build_intx(uid, 0, 2, 0, False))
    await h.drain()
    dut._log.info("INTx codes out: %s", [hex(c) for c in h.intx_out])
    assert h.intx_out[-1] == INTX_DEASSERT + 2, "the last holder's Deassert did not lower INTC"
    assert h.drops == 0
    h.finish()


@cocotb.test()
async def pme_to_ack_gathered(dut):
    """One PME_TO_Ack leaves, last, once every downstream port whose link is up has sent its own."""
    h = await start(dut, port_id=0, upstream=0)
    h.ports_up = (1 << 0) | (1 << 1) | (1 << 2) | (1 << 5)
    h.bridge_id = 0x0300
    for vc in range(2):
        for kind in range(6):
            h.set_limit(vc, kind, 100 if kind % 2 == 0 else 1800)
    h.set_limit(0, 0, 2)

    def trickle(hh):
        if hh.cycle % 7 == 0:
            hh.set_limit(0, 0, hh.limit[0][0] + 1)

    h.hooks = [trickle]
    h.turn_off((1 << 1) | (1 << 2) | (1 << 5))
    await h.run(2)
    uid = 1
    for src in (5, 1, 2):
        for _ in range(4):
            h.push(build(uid, 0, P, src, 16, rng=h.rng))
            uid += 1
        h.push(build_message(uid, 0, src, MSG_TO_ROOT, PM_PME))
        uid += 1
        h.push(build_message(uid, 0, src, MSG_GATHER, PME_TO_ACK))
        uid += 1
    await h.drain()
    await h.run(20)
    dut._log.info("round 1: %d TLPs out, PME_TO_Ack sent after %s", len(h.sent), h.pme_sent)
    assert len(h.pme_sent) == 1, f"{len(h.pme_sent)} PME_TO_Ack sent for one round"
    assert h.pme_sent[0] == (len(h.sent), 3), "PME_TO_Ack did not leave last"

    # Second round: port 5 never answers until its link goes down
    h.hooks = []
    h.open_credits()
    h.turn_off((1 << 1) | (1 << 2) | (1 << 5))
    await h.run(2)
    for src in (1, 2):
        h.push(build(uid, 0, P, src, 4, rng=h.rng))
        uid += 1
        h.push(build_message(uid, 0, src, MSG_GATHER, PME_TO_ACK))
        uid += 1
    await h.drain()
    await h.run(100)
    assert len(h.pme_sent) == 1, "PME_TO_Ack sent while port 5 had not answered"
    h.ports_up &= ~(1 << 5)
    await h.run(20)
    dut._log.info("round 2 after port 5 went down: PME_TO_Ack sent after %s", h.pme_sent)
    assert len(h.pme_sent) == 2, "the link fall of the last port did not end the round"
    assert h.drops == 0, "dropped PME_TO_Ack messages must not count as drops"
    h.finish()


@cocotb.test()
async def pme_to_ack_link_up_during_round(dut):
    """A port whose link comes up after the PME_Turn_Off is not a member: the round ends without it."""
    h = await start(dut, port_id=0, upstream=0)
    h.ports_up = (1 << 0) | (1 << 1) | (1 << 2)
    h.open_credits()
    await h.run(10)
    uid = 1

    # The PME_Turn_Off reaches ports 1 and 2, then ports 6 and 9 come up before any answer
    h.turn_off((1 << 1) | (1 << 2))
    await h.run(3)
    h.ports_up |= (1 << 6) | (1 << 9)
    await h.run(10)

    # Port 9 answers anyway and port 1 answers, which end nothing
    for src in (9, 1):
        h.push(build_message(uid, 0, src, MSG_GATHER, PME_TO_ACK))
        uid += 1
    await h.drain()
    await h.run(50)
    dut._log.info("round 1 after ports 9 and 1 answered: PME_TO_Ack sent after %s", h.pme_sent)
    assert not h.pme_sent, "the round ended before port 2, a member, answered"

    # Port 2, the last member, answers and ends the round without ports 6 and 9
    h.push(build(uid, 0, P, 2, 8, rng=h.rng))
    uid += 1
    h.push(build_message(uid, 0, 2, MSG_GATHER, PME_TO_ACK))
    uid += 1
    await h.drain()
    await h.run(50)
    dut._log.info("round 1 with ports 6 and 9 up late: PME_TO_Ack sent after %s", h.pme_sent)
    assert len(h.pme_sent) == 1, f"{len(h.pme_sent)} PME_TO_Ack sent, the round waited for a late port"
    assert h.pme_sent[0] == (len(h.sent), 3), "PME_TO_Ack did not leave after port 2's answer"

    # Round 2 reaches every port up. Port 9 falls and comes back before answering, so it has
    # left the round, and port 2's answer ends it.
    h.turn_off((1 << 1) | (1 << 2) | (1 << 6) | (1 << 9))
    await h.run(3)
    for src in (1, 6):
        h.push(build_message(uid, 0, src, MSG_GATHER, PME_TO_ACK))
        uid += 1
    await h.drain()
    await h.run(20)
    h.ports_up &= ~(1 << 9)
    await h.run(5)
    h.ports_up |= 1 << 9
    await h.run(50)
    assert len(h.pme_sent) == 1, "round 2 ended before port 2 answered"
    h.push(build_message(uid, 0, 2, MSG_GATHER, PME_TO_ACK))
    uid += 1
    await h.drain()
    await h.run(50)
    dut._log.info("round 2 after port 9 fell and came back: PME_TO_Ack sent after %s", h.pme_sent)
    assert len(h.pme_sent) == 2, "port 9 rejoined round 2 after its link came back"
    assert h.drops == 0
    h.finish()


@cocotb.test()
async def pme_turn_off_joins_open_round(dut):
    """A second PME_Turn_Off joins the open round, and answers outside a round send nothing."""
    h = await start(dut, port_id=0, upstream=0)
    h.ports_up = (1 << 0) | (1 << 1) | (1 << 2) | (1 << 3)
    h.open_credits()
    await h.run(10)
    uid = 1

    # An answer with no PME_Turn_Off before it opens no round
    h.push(build_message(uid, 0, 1, MSG_GATHER, PME_TO_ACK))
    uid += 1
    await h.drain()
    await h.run(30)
    assert not h.pme_sent, "an answer outside a round sent a PME_TO_Ack"

    # The first PME_Turn_Off reaches ports 1 and 2, and port 1 answers
    h.turn_off((1 << 1) | (1 << 2))
    await h.run(3)
    h.push(build_message(uid, 0, 1, MSG_GATHER, PME_TO_ACK))
    uid += 1
    await h.drain()
    await h.run(20)

    # The second reaches ports 1, 2 and 3. Port 1's answer stands, and 2 and 3 are awaited.
    h.turn_off((1 << 1) | (1 << 2) | (1 << 3))
    await h.run(3)
    h.push(build_message(uid, 0, 2, MSG_GATHER, PME_TO_ACK))
    uid += 1
    await h.drain()
    await h.run(30)
    assert not h.pme_sent, "the joined round ended before port 3 answered"
    h.push(build_message(uid, 0, 3, MSG_GATHER, PME_TO_ACK))
    uid += 1
    await h.drain()
    await h.run(30)
    dut._log.info("joined round: PME_TO_Ack sent after %s", h.pme_sent)
    assert h.pme_sent == [(len(h.sent), 4)], f"PME_TO_Ack rounds {h.pme_sent}, want one after 4"

    # Late second answers of ports 1 and 2 come after the round and are ignored
    for src in (1, 2):
        h.push(build_message(uid, 0, src, MSG_GATHER, PME_TO_ACK))
        uid += 1
    await h.drain()
    await h.run(30)
    assert len(h.pme_sent) == 1, "an answer after the round ended sent a PME_TO_Ack"
    assert h.drops == 0
    h.finish()


@cocotb.test()
async def pme_to_ack_passes_downstream(dut):
    """On a port that is not upstream, PME_TO_Ack messages are not gathered."""
    h = await start(dut, port_id=4, upstream=0)
    h.open_credits()
    h.turn_off(0xFFFE)
    await h.run(2)
    for i in range(1, 9):
        h.push(build_message(i, 0, 0, MSG_GATHER, PME_TO_ACK))
    await h.drain()
    assert len(h.sent) == 8 and not h.pme_sent
    h.finish()


@cocotb.test()
async def local_beside_dropped_message(dut):
    """Local TLPs picked while the VC0 posted head is a message dropped silently each leave once."""
    h = await start(dut, port_id=0, upstream=0)
    h.open_credits()
    uid = 1
    local_uid = 6000

    async def flood(messages, what):
        """Offer 40 local TLPs together with the messages, and wait for every local one."""
        nonlocal local_uid

        # Keep both local inputs busy. Local TLPs go ahead of the queues, so the messages wait at
        # the head of the VC0 posted queue while local TLPs are picked.
        offered = []
        for _ in range(20):
            for which, cls in (("cfg", CPL), ("cong", P)):
                h.push_local(which, build_local(local_uid, cls, 0))
                offered.append(local_uid)
                local_uid += 1
        for tlp in messages:
            h.push(tlp)

        # Count the local TLPs that leave while VC0 still holds the messages
        first = h.cycle
        beside = 0
        while any(u not in h.sent_uids for u in offered):
            out = len(h.local_sent_at)
            await h.step()
            if len(h.local_sent_at) > out and int(dut.o_depth.value) & 0x3FF:
                beside += 1
            if h.cycle - first >= 400:
                missing = [u for u in offered if u not in h.sent_uids]
                raise AssertionError(f"watchdog: {len(missing)} local TLPs beside {what} never "
                                     f"left, {h.drops} drops counted: {missing[:8]}")
        dut._log.info("%s: 40 local TLPs out in %d cycles, %d of them while VC0 held cells",
                      what, h.cycle - first, beside)
        assert beside > 0, f"no local TLP left while {what} were queued"
        assert h.drops == 0, f"{h.drops} drops counted beside {what}"

    # Deasserts of wires never raised, then one that raises INTD and one that lowers it
    messages = []
    for i in range(16):
        messages.append(build_intx(uid, 0, 1 + i % 8, i % 4, False))
        uid += 1
    messages.append(build_intx(uid, 0, 3, 0, True))
    messages.append(build_intx(uid + 1, 0, 3, 0, False))
    uid += 2
    await flood(messages, "no-op Deasserts")
    await h.drain()
    dut._log.info("INTx codes out: %s", [hex(c) for c in h.intx_out])
    assert h.intx_out == [INTX_ASSERT + 3, INTX_DEASSERT + 3], \
        f"INTx codes out {[hex(c) for c in h.intx_out]}"
    assert h.drops == 0, "dropped INTx messages must not count as drops"

    # Forwarded PME_TO_Acks of ports 1 to 14, then port 15's ends the round
    h.turn_off(0xFFFE)
    await h.run(2)
    messages = []
    for src in range(1, 15):
        messages.append(build_message(uid, 0, src, MSG_GATHER, PME_TO_ACK))
        uid += 1
    await flood(messages, "forwarded PME_TO_Acks")
    await h.drain()
    await h.run(20)
    assert not h.pme_sent, "PME_TO_Ack sent before port 15 answered"
    h.push(build_message(uid, 0, 15, MSG_GATHER, PME_TO_ACK))
    await h.drain()
    await h.run(20)
    dut._log.info("PME_TO_Ack sent after %s", h.pme_sent)
    assert h.pme_sent == [(len(h.sent), 15)], f"PME_TO_Ack rounds {h.pme_sent}, want one after 15"
    assert h.drops == 0, "dropped PME_TO_Ack messages must not count as drops"
    h.finish()


@cocotb.test()
async def flight_refill_after_room_seen(dut):
    """The reorder buffer model keeps 12 TLPs in flight and releases against the room it saw
    a cycle before, while the host stops and starts. First cells taken in that cycle free
    flight places that the model refills at once, which must not overflow a descriptor list."""
    h = await start(dut)
    h.open_credits()
    h.copy_flight = 12
    h.copy_latency = 14

    def host(hh):
        if hh.cycle % 24 == 0:
            hh.tx_ready_prob = hh.rng.choice([0.0, 0.25, 1.0])

    h.hooks.append(host)
    for uid in range(1, 1201):
        size = h.rng.choice([1, 1, 1, 16, 64])
        h.push(build(uid, 0, P, h.rng.randrange(16), size, rng=h.rng))
    peak = 0
    for _ in range(8000):
        await h.step()
        peak = max(peak, int(dut.u_dut.u_write.tlps_r[0].value))
        if h.idle():
            break
    dut._log.info("%d TLPs out in %d cycles, at most %d posted TLPs held", len(h.sent), h.cycle,
                  peak)
    h.hooks.remove(host)
    h.tx_ready_prob = 1.0
    await h.drain()
    assert len(h.sent) == 1200
    assert peak > 16, "the refill after a room seen with 12 descriptors free was never reached"
    h.finish()


class ListWatch:
    """Follow the cell list table: retires held back in the skid because a bank had no room
    for another list, lists parked for a cycle, the gap from each list write to the first
    read of that entry, and reads of an entry in the cycle it is written again."""

    def __init__(self, dut):
        self.write_ = dut.u_dut.u_write
        self.queues = dut.u_dut.u_queues
        self.clash_waits = 0
        self.parked = 0
        self.parked_then_read = 0
        self.written = {}
        self.gaps = []
        self.read_beside_write = 0

    def sample(self, cycle):
        """Call in the read-only phase of a cycle, after the harness has driven it."""
        retires = int(self.write_.retires.value)
        count = int(self.write_.count_r.value)
        # Entries past the skid's count hold old data, so read only the bit of the first held
        clash = str(self.write_.list_clash.value)
        if retires < count and clash[len(clash) - 1 - retires] == "1":
            self.clash_waits += 1
        writes = int(self.queues.list_we.value)
        parks = int(self.queues.park_valid_r.value)
        self.parked += bin(parks).count("1")
        if int(self.queues.i_list_re.value):
            place = int(self.queues.i_list_place.value)
            bank = place & 1
            index = int(self.queues.list_raddr[bank].value)
            if (writes >> bank) & 1 and int(self.queues.list_waddr[bank].value) == index:
                self.read_beside_write += 1
            if (bank, index) in self.written:
                landed, from_park = self.written.pop((bank, index))
                self.gaps.append(cycle - landed)
                if from_park and cycle - landed == 1:
                    self.parked_then_read += 1
        for bank in range(2):
            if (writes >> bank) & 1:
                self.written[(bank, int(self.queues.list_waddr[bank].value))] = \
                    (cycle, bool((parks >> bank) & 1))


@cocotb.test()
async def cell_lists_meet_on_a_bank(dut):
    """One-cell TLPs of four queues come up to four a cycle, so that last cells of different
    queues meet on a cell list bank: one list is parked for a cycle, and a third waits in
    the write skid, while store writes are held back as well. Every TLP leaves unaltered and
    in order, and lists that waited in the park are read in the cycle after they land."""
    h = await start(dut)
    h.open_credits()
    h.stall_prob = 0.3
    h.stall_burst = 0.03
    watch = ListWatch(dut)
    queues = [(0, P), (0, NP), (1, CPL), (1, P)]
    total = 1200
    for uid in range(1, total + 1):
        vc, cls = h.rng.choice(queues)
        size = 0 if cls == NP else h.rng.choice([1, 1, 1, 4])
        h.push(build(uid, vc, cls, h.rng.randrange(16), size, rng=h.rng))
    while not h.idle():
        assert h.cycle < 20000, "watchdog: cell list traffic still waiting"
        await h.step()
        watch.sample(h.cycle)
    dut._log.info("%d TLPs out in %d cycles, %d lists parked, %d read in the cycle after they "
                  "landed, %d retires held for a list bank", len(h.sent), h.cycle, watch.parked,
                  watch.parked_then_read, watch.clash_waits)
    assert len(h.sent) == total
    assert watch.parked > 0, "no list was ever parked"
    assert watch.clash_waits > 0, "no retire ever waited for a list bank"
    assert watch.parked_then_read > 0, "no parked list was read in the cycle after it landed"
    assert min(watch.gaps) >= 1, "a list was read in the cycle it was written"
    assert watch.read_beside_write == 0, "a list was written again in the cycle of its read"
    h.finish()


@cocotb.test()
async def cell_lists_near_full(dut):
    """With posted header credits at zero the model fills the VC0 posted queue past the 16
    descriptors of the room, using the flight places that first cells free in the cycle the
    room is used, while store writes are held back. Credits then come back one at a time, so
    every list place is popped and written again while the queue stays nearly full."""
    h = await start(dut)

    def top_up(hh):
        for vc in range(2):
            for kind in range(6):
                if (vc, kind) != (0, PH):
                    hh.grant(vc, kind, 4000)

    h.hooks.append(top_up)
    h.copy_flight = 12
    h.copy_latency = 14
    h.stall_prob = 0.3
    watch = ListWatch(dut)
    uid = 1
    for _ in range(4):
        h.push(build(uid, 0, P, h.rng.randrange(16), 1, rng=h.rng))
        uid += 1
    await h.run(40)
    for _ in range(396):
        h.push(build(uid, 0, P, h.rng.randrange(16), h.rng.choice([1, 1, 2]), rng=h.rng))
        uid += 1
    peak = 0
    for _ in range(60):
        await h.step()
        watch.sample(h.cycle)
        peak = max(peak, int(dut.u_dut.u_write.tlps_r[0].value))
    while not h.idle():
        assert h.cycle < 20000, "watchdog: near-full queue still waiting"
        if h.cycle % 2 == 0:
            h.grant(0, PH, 1)
        await h.step()
        watch.sample(h.cycle)
        peak = max(peak, int(dut.u_dut.u_write.tlps_r[0].value))
    dut._log.info("%d TLPs out in %d cycles, at most %d posted TLPs held, %d list reads, "
                  "%d beside a write of their entry", len(h.sent), h.cycle, peak,
                  len(watch.gaps), watch.read_beside_write)
    assert len(h.sent) == uid - 1
    assert peak > 16, "the queue never held more TLPs than the room's 16 descriptors"
    assert watch.read_beside_write == 0, "a list was written again in the cycle of its read"
    h.finish()


@cocotb.test()
async def beat_held_at_link_fall(dut):
    """A beat held by the controller is not offered in the cycle the link falls; its reads are discarded, counted and returned for UR."""
    h = await start(dut)
    h.open_credits()
    h.tx_ready_prob = 0.0
    h.push(build(1, 0, P, 5, 1, rng=h.rng))
    h.push(build(2, 0, NP, 5, rng=h.rng))
    h.push(build(3, 0, NP, 9, rng=h.rng))
    await h.run(60)

    # Take the write alone, so that both reads load the next beat, which is then held
    h.tx_ready_prob = 1.0
    await h.step()
    h.tx_ready_prob = 0.0
    await h.run(20)
    assert [t.uid for t in h.sent] == [1], "the write did not leave alone"
    assert int(dut.o_tx_valid.value), "the reads never reached the output register"
    assert int(dut.o_tx_sop.value) == 3, "the held beat does not carry both reads"
    dut._log.info("beat with two reads held at cycle %d", h.cycle)

    # Drop the link in a cycle in which the controller is ready
    h.link_up = False
    h.tx_ready_prob = 1.0
    h.discardable.update((2, 3))
    await h.step()
    assert not {2, 3} & h.sent_uids, "a read left in the cycle of the link fall"
    await h.run(20)
    h.link_up = True
    h.consumed = [[0] * 6 for _ in range(2)]
    h.limit = [[0] * 6 for _ in range(2)]
    await h.run(40)
    lost = h.check_discards()
    dut._log.info("%d reads discarded, %d UR entries, %d drops, %d TLPs counted as sent", lost,
                  len(h.ur), h.drops, h.stat_tlps)
    assert lost == 2 and len(h.ur) == 2 and h.drops == 2
    assert h.stat_tlps == 1, "a discarded read was counted as sent"
    h.finish()


def with_tc(tlp, tc):
    """Set the traffic class of a TLP's header."""
    tlp.dwords[0] = (tlp.dwords[0] & ~(7 << 20)) | (tc << 20)
    return tlp


@cocotb.test()
async def local_tlps_on_own_vc(dut):
    """Local TLPs wait for and are charged to the VC that the TC in their own header maps to."""
    h = await start(dut)
    h.tc_vc = 0xF0
    tight = {(1, PH), (1, CPLH)}

    def top_up(hh):
        for vc in range(2):
            for kind in range(6):
                if (vc, kind) not in tight:
                    hh.grant(vc, kind, 4000)

    h.hooks.append(top_up)
    await h.run(4)

    # TC 0 and TC 3 map to VC0, which has credits
    h.push_local("cfg", with_tc(build_local(1000, CPL, 3), 0))
    h.push_local("cong", with_tc(build_local(1001, P, 4), 3))
    await h.run(40)
    assert {1000, 1001} <= h.sent_uids, "local TLPs on VC0 did not leave"

    # TC 5 and TC 6 map to VC1, which has no posted or completion header credits
    h.push_local("cfg", with_tc(build_local(1002, CPL, 3), 5))
    h.push_local("cong", with_tc(build_local(1003, P, 4), 6))
    for uid in range(1, 11):
        h.push(build(uid, 0, P, 2, 4, rng=h.rng))
    await h.run(300)
    assert not {1002, 1003} & h.sent_uids, "a local TLP left without a VC1 header credit"
    assert all(uid in h.sent_uids for uid in range(1, 11)), "VC0 writes were held"
    dut._log.info("local TLPs of TC 5 and 6 wait for VC1 credits while VC0 traffic leaves")

    # One VC1 credit of each type, wanted by a local and a queued TLP each
    h.push(build(20, 1, CPL, 6, 1, rng=h.rng))
    h.push(build(21, 1, P, 6, 1, rng=h.rng))
    await h.run(40)
    h.set_limit(1, CPLH, 1)
    h.set_limit(1, PH, 1)
    await h.run(200)
    cpl_out = len({1002, 20} & h.sent_uids)
    posted_out = len({1003, 21} & h.sent_uids)
    dut._log.info("with one VC1 credit each: %d completion and %d posted TLP out", cpl_out,
                  posted_out)
    assert cpl_out == 1 and posted_out == 1
    tight.clear()
    await h.drain()

    # The VC0 completion count holds only VC0 completions, so exactly one more credit passes one
    tight.add((0, CPLH))
    h.set_limit(0, CPLH, h.consumed[0][CPLH] + 1)
    h.push(build(30, 0, CPL, 7, 1, rng=h.rng))
    await h.run(100)
    assert 30 in h.sent_uids, "a VC0 completion credit was taken by a TLP of another VC"
    h.finish()

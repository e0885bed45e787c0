"""Sequencing unit tests against a fake egress and a fake balancer."""
import cocotb

from seq_model import CLS_CPL, CLS_NP, CLS_P, SEQ_MOD, SeqBench


async def start(dut, seed):
    ports = len(dut.o_req_flat) // 21
    planes = len(dut.o_bind_pending)
    bench = SeqBench(dut, ports, planes, seed)
    await bench.start()
    return bench


def random_traffic(rate, **fixed):
    """Up to two random TLPs a cycle."""

    def stimulus(b):
        for _ in range(2):
            if b.rng.random() < rate and len(b.pending) < 4:
                tlp = b.new_tlp(**fixed)
                # Credits keep blocked classes from filling the ingress buffer
                if tlp["cls"] in b.deny_classes and len(b.tlps) > 600:
                    tlp = b.new_tlp(cls=CLS_P, **{k: v for k, v in fixed.items() if k != "cls"})
                b.queue(tlp)

    return stimulus


@cocotb.test()
async def test_numbering_and_binds(dut):
    """Random traffic with every request granted: numbering, barriers, lookups and pushes."""
    bench = await start(dut, 1)
    await bench.run(3000, random_traffic(0.6))
    await bench.drain(400)
    bench.summary()
    assert bench.bound == bench.enqueued, f"{bench.bound} bound of {bench.enqueued}"
    assert bench.double_binds > 0, "never two binds in one cycle"
    assert bench.double_requests > 0, "never two requests in one cycle"


@cocotb.test()
async def test_go_back(dut):
    """Space denies and window denies: the unit goes back to the denied TLP and retries it."""
    bench = await start(dut, 2)
    bench.deny_prob = 0.25
    bench.release_prob = 0.02
    await bench.run(3000, random_traffic(0.5, ncells=1))
    bench.deny_prob = 0.0
    bench.release_prob = 1.0
    await bench.drain(2000)
    bench.summary()
    assert bench.retries > 50, f"only {bench.retries} retries"
    assert bench.bound == bench.enqueued


@cocotb.test()
async def test_posted_not_held(dut):
    """NP and CPL are denied for ever while posted TLPs of the same egresses keep binding."""
    bench = await start(dut, 3)
    bench.deny_classes = {CLS_NP, CLS_CPL}
    await bench.run(2500, random_traffic(0.6))
    await bench.drain(1000)
    bench.summary()
    posted_left = [t for t in bench.tlps.values() if t["cls"] == CLS_P]
    assert not posted_left, f"{len(posted_left)} posted TLPs held"
    assert bench.bound > 1000


@cocotb.test()
async def test_np_waits_for_posted(dut):
    """A read behind 200 posted writes whose grants are held back waits for all of them."""
    bench = await start(dut, 4)
    bench.deny_classes = {CLS_P}
    for _ in range(200):
        bench.queue(bench.new_tlp(egress=2, vc=0, cls=CLS_P, ro=0, ido=0, ncells=1))
    bench.queue(bench.new_tlp(egress=2, vc=0, cls=CLS_NP, ro=0, ncells=1))
    bench.queue(bench.new_tlp(egress=2, vc=0, cls=CLS_CPL, ro=1, ncells=1))
    await bench.run(600)
    reads = [t for t in bench.tlps.values() if t["cls"] == CLS_NP]
    assert reads and not reads[0]["granted"], "read granted ahead of its posted writes"
    cpl = [t for t in bench.tlps.values() if t["cls"] == CLS_CPL]
    assert not cpl, "completion with RO held behind posted writes"
    dut._log.info("read still waits after 600 cycles, completion with RO bound")
    bench.deny_classes = set()
    await bench.drain(1500)
    bench.summary()


@cocotb.test()
async def test_sequence_wrap(dut):
    """One posted stream runs past 4096 TLPs, so its 12-bit numbers wrap."""
    bench = await start(dut, 5)
    total = SEQ_MOD + 300
    for _ in range(total):
        bench.queue(bench.new_tlp(egress=3, vc=1, cls=CLS_P, ncells=1))
    for cycle in range(0, 6000, 1000):
        await bench.run(1000)
        dut._log.info("cycle %d: %d of %d bound", bench.cycle, bench.bound, total)
    await bench.drain(1000)
    bench.summary()
    assert bench.bound == total


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset under traffic, then numbering restarts at zero and an enqueue in the first cycle binds."""
    bench = await start(dut, 6)
    bench.deny_prob = 0.1
    await bench.run(800, random_traffic(0.6))
    dut._log.info("reset with %d TLPs queued", len(bench.tlps))
    await bench.reset(3)
    bench.deny_prob = 0.0
    bench.queue(bench.new_tlp(egress=0, vc=0, cls=CLS_P, ncells=2))
    await bench.run(800, random_traffic(0.5))
    await bench.drain(400)
    bench.summary()
    assert bench.bound == bench.enqueued


@cocotb.test()
async def test_met_pointer_walk(dut):
    """Reads and completions interleaved with held posted writes on two egresses are met one by one."""
    bench = await start(dut, 7)
    bench.deny_classes = {CLS_P}
    for _ in range(60):
        for egress in (1, 2):
            bench.queue(bench.new_tlp(egress=egress, vc=1, cls=CLS_P, ro=0, ido=0, ncells=1))
            bench.queue(bench.new_tlp(egress=egress, vc=1, cls=bench.rng.choice([CLS_NP, CLS_CPL]),
                                      ro=0, ncells=1))
    await bench.run(300)
    early = [t for t in bench.tlps.values() if t["cls"] != CLS_P and t["granted"]]
    assert not early, f"{len(early)} reads or completions granted ahead of their posted writes"
    dut._log.info("cycle %d: posted grants released", bench.cycle)
    bench.deny_classes = set()
    await bench.drain(1500)
    bench.summary()
    assert bench.bound == bench.enqueued


@cocotb.test()
async def test_two_a_cycle(dut):
    """One-cell writes to four egresses at two enqueues a cycle leave as two requests and two binds a cycle."""
    bench = await start(dut, 8)
    total = 2000
    for i in range(total):
        bench.queue(bench.new_tlp(egress=i % bench.ports, vc=0, cls=CLS_P, ro=0, ido=0, ncells=1))
    await bench.run(200)
    first = bench.bound
    await bench.run(600)
    rate = (bench.bound - first) / 600
    dut._log.info("steady rate %.2f binds a cycle over cycles 200 to 800 (target 2)", rate)
    await bench.drain(1000)
    bench.summary()
    assert bench.bound == total
    assert rate >= 1.95, f"{rate:.2f} binds a cycle, below 2"


@cocotb.test()
async def test_idle_timing(dut):
    """A lone TLP at an idle stream is requested 2 cycles and pushed 8 cycles after its enqueue."""
    bench = await start(dut, 9)
    classes = [CLS_P, CLS_NP, CLS_CPL]
    for i in range(48):
        bench.queue(bench.new_tlp(egress=i % bench.ports, vc=(i // bench.ports) % 2,
                                  cls=classes[i % 3], ro=0, ido=0, ncells=1 + i % 9))
        await bench.run(12)
    await bench.drain(100)
    bench.summary()
    requests = sorted({r for r, _ in bench.timings})
    pushes = sorted({p for _, p in bench.timings})
    dut._log.info("enqueue to request %s cycles, enqueue to push %s cycles", requests, pushes)
    assert bench.bound == bench.enqueued == 48
    assert requests == [2], f"enqueue to request {requests}, expected 2"
    assert pushes == [8], f"enqueue to push {pushes}, expected 8"

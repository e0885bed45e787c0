"""Sequencing unit tests against a fake egress and a fake balancer."""
import cocotb

from seq_model import NUM_TAGS, CLS_CPL, CLS_NP, CLS_P, SEQ_MOD, SeqBench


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
                # Credits keep blocked classes from filling the ingress buffer, here to 600 of
                # 1,024 tags or the same share of fewer
                if tlp["cls"] in b.deny_classes and len(b.tlps) > 600 * NUM_TAGS // 1024:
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


async def deny_stall(bench, seq, denies):
    """Deny one request of a backlogged posted stream `denies` times in a row and measure the stall."""
    stream = (1, 0, CLS_P)
    bench.forced_denies[stream + (seq,)] = denies
    for _ in range(300):
        bench.queue(bench.new_tlp(egress=1, vc=0, cls=CLS_P, ro=0, ido=0, ncells=1))
    await bench.run(400)
    await bench.drain(200)
    bench.summary()
    assert bench.bound == bench.enqueued
    deny_cycles = [c for c, key, s, grant in bench.answer_log if key == stream and s == seq and not grant]
    retry_cycles = [c for c, key, s, retry in bench.request_log if key == stream and s == seq and retry]
    grant_cycle = next(c for c, key, s, grant in bench.answer_log if key == stream and s == seq and grant)
    before = next(c for c, key, s, grant in bench.answer_log if key == stream and s == seq - 1 and grant)
    after = next(c for c, key, s, grant in bench.answer_log if key == stream and s == seq + 1 and grant)
    gaps = [r - d for d, r in zip(deny_cycles, retry_cycles)]
    bench.log.info("%d deny(s) of seq %d: retries requested %s cycles after each deny answer; grants of "
                   "seq %d, %d and %d at cycles %d, %d and %d, so the stream lost %d cycles of grants",
                   denies, seq, gaps, seq - 1, seq, seq + 1, before, grant_cycle, after,
                   after - before - 2)
    return gaps, after - before - 2


@cocotb.test()
async def test_deny_stall(dut):
    """One deny of a backlogged stream: the retry follows the deny answer within 3 cycles."""
    bench = await start(dut, 10)
    gaps, lost = await deny_stall(bench, 100, 1)
    assert len(gaps) == 1 and gaps[0] <= 3, f"retry {gaps} cycles after the deny answer, expected 3 at most"
    assert lost <= 6, f"one deny cost {lost} cycles of grants, expected at most 6"


@cocotb.test()
async def test_deny_backoff(dut):
    """Denies in a row back off: retries within 3 cycles, then after 2 and 4 ticks of 4 cycles plus 3."""
    bench = await start(dut, 11)
    gaps, _ = await deny_stall(bench, 100, 3)
    assert len(gaps) == 3, f"{len(gaps)} retries for 3 denies"
    assert gaps[0] <= 3, f"first retry {gaps[0]} cycles after the deny answer, expected 3 at most"
    assert 3 + 5 <= gaps[1] <= 3 + 8, f"second retry {gaps[1]} cycles after the deny, expected 8 to 11"
    assert 3 + 13 <= gaps[2] <= 3 + 16, f"third retry {gaps[2]} cycles after the deny, expected 16 to 19"


def waits_and_forwards(dut):
    return {name: int(getattr(dut, f"o_{name}").value)
            for name in ("order_waits", "order_forwards", "skip_waits", "skip_forwards", "info_forwards")}


@cocotb.test()
async def test_link_bank_waits(dut):
    """Two enqueues a cycle whose links meet on a bank, for 12,000 cycles: links are held, never lost."""
    bench = await start(dut, 12)
    bench.force_link_conflicts = True
    bench.deny_prob = 0.05
    before = waits_and_forwards(dut)

    def stimulus(b):
        # Keep a backlog over the 24 streams of four egresses, posted and non-posted mixed, so
        # that requests and met pointers read links written a cycle or two before
        while len(b.pending) < 24:
            b.queue(b.new_tlp(egress=b.rng.randrange(4), vc=b.rng.randrange(2),
                              cls=b.rng.choice([CLS_P, CLS_P, CLS_NP, CLS_CPL]), ncells=1))

    # Pair the enqueues for 12,000 cycles, in three phases: few denies, many denies (long lists
    # whose tails pile up on one parity), and few denies again
    for phase, deny in enumerate((0.05, 0.4, 0.05)):
        bench.deny_prob = deny
        await bench.run(4000, stimulus)
        dut._log.info("phase %d done: %d pairs whose link tails share a bank so far, most links held "
                      "at once: order %d, two ahead %d", phase, bench.link_conflicts,
                      int(dut.order_deepest.value), int(dut.skip_deepest.value))
    bench.deny_prob = 0.0
    await bench.drain(3000)
    bench.summary()
    after = waits_and_forwards(dut)
    delta = {k: after[k] - before[k] for k in after}
    dut._log.info("%d enqueue pairs sent to streams whose link tails share a bank; %s", bench.link_conflicts,
                  ", ".join(f"{k} {v}" for k, v in delta.items()))
    dut._log.info("most links held at once: order %d, two ahead %d", int(dut.order_deepest.value),
                  int(dut.skip_deepest.value))
    assert bench.bound == bench.enqueued
    assert bench.link_conflicts > 3000, "too few paired enqueues"
    assert delta["order_waits"] > 100 and delta["skip_waits"] > 100, "too few link writes held"
    assert delta["order_forwards"] > 0 and delta["skip_forwards"] > 0, "no link read taken forward"


@cocotb.test()
async def test_tags_near_full(dut):
    """Every tag in use while reads and completions are held: lane 0 takes odd tags, links still meet."""
    bench = await start(dut, 13)
    bench.force_link_conflicts = True
    bench.deny_classes = {CLS_NP, CLS_CPL}
    odd_on_lane0 = 0

    def stimulus(b):
        while len(b.pending) < 8:
            b.queue(b.new_tlp(egress=b.rng.randrange(4), vc=b.rng.randrange(2),
                              cls=b.rng.choice([CLS_P, CLS_NP, CLS_CPL]), ncells=1))

    for _ in range(40):
        await bench.run(50, stimulus)
        if not bench.free_tags[0]:
            odd_on_lane0 += 1
    held = len(bench.tlps)
    dut._log.info("%d of %d tags held, %d of 40 samples with no even tag free", held, NUM_TAGS, odd_on_lane0)
    assert held >= NUM_TAGS - 4, f"only {held} tags in use"
    bench.deny_classes = set()
    bench.pending.clear()
    await bench.drain(4000)
    bench.summary()
    after = waits_and_forwards(dut)
    dut._log.info("link waits %d and %d, forwards %d and %d", after["order_waits"], after["skip_waits"],
                  after["order_forwards"], after["skip_forwards"])
    assert bench.bound == bench.enqueued
    assert odd_on_lane0 > 0, "the even tags never ran out"

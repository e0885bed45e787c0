"""Reservations under the dynamic threshold of the shared pool, and the claimant."""

import collections

import cocotb

from reseq_env import CPL, FLOOR, NP, P, WINDOW, threshold_fill
from test_reseq import all_rooms, make_env

# Cycles from a TLP's release to its space in the shared pool's accounting
RETURN = 3


def worst_bound(env, t_rel, t_try):
    """Reservation wait bound of the specification, from the observed release and try times:
    a tenure of the claim lasts at most U = 12 T_rel + T_try + 6 cycles."""
    n = env.num_ports
    tenure = 12 * t_rel + t_try + 6
    return t_rel + t_try + n * tenure + 2 * n - 1


def pools_floor(shared, pools):
    """Fewest free shared cells that the dynamic threshold allows while `pools` (VC, class)
    pairs hold shared cells: S / 2 ** pools, rounded up (the reservation section of the unit
    document derives it). Pairs that fill one after another reach it."""
    return -(-shared // (1 << pools))


def chain_holds(held, free):
    """The rule's condition on a set of holdings: in the order of their last grants, each pair
    holds at most the free cells plus what the pairs granted after it hold. The order that
    puts the largest holding first is the most lenient one, so it is checked."""
    ordered = sorted(held, reverse=True)
    return all(h <= free + sum(ordered[j + 1:]) for j, h in enumerate(ordered))


def fits(held, free, ncells):
    """The dynamic threshold: n shared cells go to a (VC, class) holding `held` only if
    held + n is at most the free cells left after the grant."""
    return held + ncells <= free - ncells


async def settle(env, tlps, limit, label):
    """Run until every TLP of the list that expects an answer has had its first one."""
    keys = {(t.src, t.cls, t.vc, t.index) for t in tlps}
    start = env.cycle
    while keys & env.expect_rsp.keys():
        if env.cycle - start > limit:
            raise AssertionError(f"{label}: answers missing after {limit} cycles")
        await env.run(20)
    await env.run(40)


def grant_waits(env, tlps):
    """Wait of each granted TLP from its first request, and the longest gap between tries."""
    tries = collections.defaultdict(list)
    wanted = {t.key for t in tlps}
    for cycle, src, tlp, _ in env.request_log:
        if tlp.key in wanted:
            tries[tlp.key].append(cycle)
    waits = []
    t_try = 0
    for tlp in tlps:
        cycles = sorted(tries[tlp.key])
        if tlp.granted_at is None or not cycles:
            continue
        waits.append(tlp.granted_at - cycles[0])
        for before, after in zip(cycles, cycles[1:]):
            t_try = max(t_try, after - before)
    return waits, t_try


def posted_t_rel(env):
    """Longest grant-to-return time of the posted TLPs, which all leave in these tests."""
    posted = [t for stream in env.streams.values() if stream.cls == P for t in stream.tlps]
    return max(t.released_at - t.granted_at for t in posted) + RETURN


@cocotb.test()
async def test_threshold_rules(dut):
    """Answers one at a time: floor first, then shared cells while held + n fits the free
    cells left after the grant, for three (VC, class) pairs in turn with nothing returned."""
    env = make_env(dut, 22)
    await env.start()
    all_rooms(env, 0, 0)
    env.max_outstanding = 1
    env.backoff = (4, 4)
    free = env.shared

    # Source 0, posted VC 0: its floor, then 9-cell writes to the threshold and one more
    for _ in range(FLOOR):
        tlp = env.add_tlp(0, 0, P, 1)
        env.expect_rsp[(0, P, 0, tlp.index)] = (1, 0)
    held = 0
    while True:
        tlp = env.add_tlp(0, 0, P, 9)
        if fits(held, free, 9):
            env.expect_rsp[(0, P, 0, tlp.index)] = (1, 1)
            held += 9
            free -= 9
        else:
            env.expect_rsp[(0, P, 0, tlp.index)] = (0, 0)
            claimant = tlp
            break
    posted_held = held
    await settle(env, env.streams[(0, 0, P)].tlps, 2000, "posted")
    dut._log.info("posted VC 0 holds %d shared cells (model %d), %d free, next write denied",
                  env.class_used[0][P], posted_held, free)
    assert env.class_used[0][P] == posted_held, "posted VC 0 did not stop at its threshold"

    # Source 1, NP VC 0, 2-cell reads: the floor, then the threshold of an empty class
    held = 0
    reads = []
    for _ in range(FLOOR // 2):
        tlp = env.add_tlp(1, 0, NP, 2)
        env.expect_rsp[(1, NP, 0, tlp.index)] = (1, 0)
        reads.append(tlp)
    while True:
        tlp = env.add_tlp(1, 0, NP, 2)
        reads.append(tlp)
        if fits(held, free, 2):
            env.expect_rsp[(1, NP, 0, tlp.index)] = (1, 1)
            held += 2
            free -= 2
        else:
            env.expect_rsp[(1, NP, 0, tlp.index)] = (0, 0)
            break
    np_held = held
    await settle(env, reads, 2000, "reads")
    dut._log.info("NP VC 0 holds %d shared cells (model %d), %d free", env.class_used[0][NP],
                  np_held, free)
    assert env.class_used[0][NP] == np_held, "NP VC 0 did not stop at its threshold"

    # Source 2, completions on VC 1, 8 cells each
    held = 0
    completions = []
    for _ in range(FLOOR // 8):
        tlp = env.add_tlp(2, 1, CPL, 8)
        env.expect_rsp[(2, CPL, 1, tlp.index)] = (1, 0)
        completions.append(tlp)
    while True:
        tlp = env.add_tlp(2, 1, CPL, 8)
        completions.append(tlp)
        if fits(held, free, 8):
            env.expect_rsp[(2, CPL, 1, tlp.index)] = (1, 1)
            held += 8
            free -= 8
        else:
            env.expect_rsp[(2, CPL, 1, tlp.index)] = (0, 0)
            break
    await settle(env, completions, 2000, "completions")
    dut._log.info("completions VC 1 hold %d shared cells (model %d), %d free",
                  env.class_used[1][CPL], held, free)
    assert env.class_used[1][CPL] == held, "completions VC 1 did not stop at their threshold"
    assert env.shared - env.shared_used == free, "free shared cells differ from the model"
    assert not env.expect_rsp, f"{len(env.expect_rsp)} expected answers never came"

    # Open the output queues and let everything leave, the claimant included
    all_rooms(env, 64, 8)
    await env.drain(6000, "threshold rules")
    assert claimant.granted_at is not None, "the claimant was never granted"
    env.finish("threshold rules")


@cocotb.test()
async def test_lone_class_holds_half_the_pool(dut):
    """Every source sends 1-cell posted writes on VC 0 into a closed output queue. The class
    takes every floor and then half the shared pool, and no more."""
    env = make_env(dut, 23)
    await env.start()
    all_rooms(env, 0, 0)
    for _ in range(40):
        for src in range(env.num_ports):
            env.add_tlp(src, 0, P, 1)
    await env.run(1500)
    expect = threshold_fill(env.shared, 1)
    dut._log.info("floors hold %d cells, posted VC 0 holds %d shared cells of %d (model %d)",
                  sum(env.floor_used), env.class_used[0][P], env.shared, expect)
    assert sum(env.floor_used) == FLOOR * env.num_ports, "floors not filled"
    assert env.class_used[0][P] == expect, "a lone class did not take half the pool"
    all_rooms(env, 64, 8)
    await env.drain(8000, "lone class")
    env.finish("lone class")


@cocotb.test()
async def test_six_pools_keep_a_seventh_free(dut):
    """All six (VC, class) pairs ask at the same rate for 1-cell TLPs into closed output
    queues, each from four sources that send that class alone on both VCs, so that no
    barrier holds a stream back. Every pair must hold shared cells, the holdings must meet the
    rule's condition in some order of last grants, and at least S / 64 rounded up must stay
    free, the exact bound of the rule with six pairs holding. Pairs that grow alike leave
    about S / 7 free, which is logged but is not a guarantee of the rule."""
    env = make_env(dut, 24)
    await env.start()
    all_rooms(env, 0, 0)
    group = env.num_ports // 4
    for _ in range(44):
        for src in range(3 * group):
            for vc in range(2):
                env.add_tlp(src, vc, (P, NP, CPL)[src // group], 1)
    await env.run(2000)
    free = env.shared - env.shared_used
    held = [env.class_used[vc][cls] for vc in range(2) for cls in (P, NP, CPL)]
    bound = pools_floor(env.shared, 6)
    dut._log.info("shared cells held per (VC, class) %s, %d free of %d, rule bound %d, "
                  "S / 7 is %d", held, free, env.shared, bound, env.shared // 7)
    assert min(held) > 0, "not every (VC, class) holds shared cells"
    assert chain_holds(held, free), f"holdings {held} with {free} free break the threshold"
    assert free >= bound, f"only {free} shared cells free with all six holding, bound {bound}"
    all_rooms(env, 64, 8)
    await env.drain(10000, "six pools")
    env.finish("six pools")


@cocotb.test()
async def test_six_pools_filled_in_turn(dut):
    """The six (VC, class) pairs fill the pool one after another with 1-cell TLPs into
    closed output queues. Each pair sends from enough sources of its own that the window of
    64 TLPs per stream leaves it more than its share, after their floors fill. Each pair must
    stop at exactly the holding that the rule gives against the cells left free by the pairs
    before it, so the free cells end at exactly S / 64 rounded up, the rule's bound."""
    env = make_env(dut, 27)
    await env.start()
    all_rooms(env, 0, 0)
    free = env.shared
    pairs = [(vc, cls) for vc in range(2) for cls in (P, NP, CPL)]
    expect = []
    next_src = 0
    for number, (vc, cls) in enumerate(pairs):
        share = threshold_fill(free, 1)
        count = -(-(share + 8) // (WINDOW - FLOOR))
        sources = range(next_src, next_src + count)
        next_src += count
        for _ in range(WINDOW):
            for src in sources:
                env.add_tlp(src, vc, cls, 1)
        await env.run(600)
        free -= share
        expect.append(share)
        dut._log.info("pair %d (VC %d, class %d) holds %d shared cells (model %d), %d free",
                      number, vc, cls, env.class_used[vc][cls], share,
                      env.shared - env.shared_used)
        assert env.class_used[vc][cls] == share, f"pair {number} did not stop at the threshold"
    bound = pools_floor(env.shared, 6)
    left = env.shared - env.shared_used
    dut._log.info("holdings %s leave %d free, rule bound %d, S / 7 is %d", expect, left, bound,
                  env.shared // 7)
    assert left == free == bound, f"{left} cells free, model {free}, bound {bound}"
    all_rooms(env, 64, 8)
    await env.drain(10000, "six pools in turn")
    env.finish("six pools in turn")


@cocotb.test()
async def test_held_reads_leave_room_for_others(dut):
    """Non-posted credits held at zero: six sources send 1-cell reads on VC 0 that cannot
    leave and fill their floors and what the threshold lets them take of the pool. Posted
    writes on VC 0, from a source whose floor is full of reads and from others, and
    completions on VC 1 must all still be granted and leave."""
    env = make_env(dut, 25)
    await env.start()
    all_rooms(env, 128, 8)
    env.tx_cap[0][NP] = 0
    readers = range(6)
    for _ in range(60):
        for src in readers:
            env.add_tlp(src, 0, NP, 1)
    await env.run(1200)
    expect = threshold_fill(env.shared, 1)
    dut._log.info("held reads: %d floor cells, %d shared cells (model %d)",
                  sum(env.floor_used[src] for src in readers), env.class_used[0][NP], expect)
    assert env.class_used[0][NP] == expect, "held reads did not stop at their threshold"

    # Posted writes and completions while the reads stay
    others = []
    for _ in range(30):
        others.append(env.add_tlp(0, 0, P, 9))
        for src in range(6, 10):
            others.append(env.add_tlp(src, 0, P, 9))
        for src in range(10, 13):
            others.append(env.add_tlp(src, 1, CPL, 4))
    start = env.cycle
    while any(t.released_at is None for t in others):
        if env.cycle - start > 20000:
            break
        await env.run(500)
        dut._log.info("cycle %d: %d of %d writes and completions released", env.cycle,
                      sum(t.released_at is not None for t in others), len(others))
    stuck = [t for t in others if t.released_at is None]
    assert not stuck, f"{len(stuck)} writes or completions held behind the reads, first {stuck[0]}"
    assert env.class_used[0][NP] == expect, "held reads lost cells they cannot return"
    env.tx_cap[0][NP] = 64
    await env.drain(20000, "held reads")
    env.finish("held reads")


@cocotb.test()
async def test_claimants_among_small_requests(dut):
    """Sources 0 to 2 have floors full of held reads and send 9-cell writes, while the other
    sources flood 1-cell writes of the same (VC, class) and 1-cell TLPs of other classes.
    Each large write must be granted within the specification's reservation wait bound."""
    env = make_env(dut, 26)
    await env.start()
    all_rooms(env, 128, 8)
    env.tx_cap[0][NP] = 0
    large_sources = range(3)
    for src in large_sources:
        for _ in range(FLOOR):
            env.add_tlp(src, 0, NP, 1)
    await env.run(150)
    writes = []
    for _ in range(15):
        for src in large_sources:
            writes.append(env.add_tlp(src, 0, P, 9))
    for _ in range(200):
        for src in range(3, env.num_ports):
            env.add_tlp(src, 0, P, 1)
            env.add_tlp(src, 1, CPL, 1)
    env.tx_drain[0][P] = 2
    start = env.cycle
    while any(t.granted_at is None for t in writes):
        if env.cycle - start > 40000:
            break
        await env.run(500)
        dut._log.info("cycle %d: %d of %d large writes granted, %d denies so far", env.cycle,
                      sum(t.granted_at is not None for t in writes), len(writes), env.denies)
    waits, t_try = grant_waits(env, writes)
    env.tx_cap[0][NP] = 64
    await env.drain(40000, "claimants")
    t_rel = posted_t_rel(env)
    bound = worst_bound(env, t_rel, t_try)
    dut._log.info("large writes: %d granted, worst wait %s cycles, bound %d from T_rel %d and "
                  "T_try %d", len(waits), max(waits) if waits else None, bound, t_rel, t_try)
    assert len(waits) == len(writes), f"{len(writes) - len(waits)} large writes never granted"
    assert max(waits) <= bound, f"a large write waited {max(waits)} cycles, bound {bound}"
    env.finish("claimants")


@cocotb.test()
async def test_large_write_wait_bounded(dut):
    """Source 0's 9-cell writes against fifteen sources of 1-cell writes that take every freed
    cell, with source 0's floor full of reads that cannot leave."""
    env = make_env(dut, 21)
    await env.start()
    all_rooms(env, 128, 8)

    # Fill source 0's floor with reads held by a closed output queue
    env.tx_cap[0][NP] = 0
    for _ in range(FLOOR):
        env.add_tlp(0, 0, NP, 1)
    await env.run(100)
    dut._log.info("source 0's floor holds %d cells of held reads", env.floor_used[0])

    # Flood the posted pool of VC 0 from every other source, drained two cells a cycle
    writes = [env.add_tlp(0, 0, P, 9) for _ in range(40)]
    for _ in range(300):
        for src in range(1, env.num_ports):
            env.add_tlp(src, 0, P, 1)
    env.tx_drain[0][P] = 2
    start = env.cycle
    while any(t.granted_at is None for t in writes):
        if env.cycle - start > 40000:
            break
        await env.run(500)
        granted = sum(t.granted_at is not None for t in writes)
        dut._log.info("cycle %d: %d of %d large writes granted, %d denies so far", env.cycle,
                      granted, len(writes), env.denies)
    waits, t_try = grant_waits(env, writes)

    # Open the reads' queue and let everything leave
    env.tx_cap[0][NP] = 64
    await env.drain(40000, "large write")
    # The held reads leave only once their queue opens, so only posted TLPs give T_rel
    t_rel = posted_t_rel(env)
    bound = worst_bound(env, t_rel, t_try)
    worst = max(waits) if waits else None
    dut._log.info("large writes: %d granted, wait median %s, worst %s cycles", len(waits),
                  sorted(waits)[len(waits) // 2] if waits else None, worst)
    dut._log.info("observed T_rel %d and T_try %d cycles give a bound of %d cycles", t_rel,
                  t_try, bound)
    assert len(waits) == len(writes), f"{len(writes) - len(waits)} large writes never granted"
    assert worst <= bound, f"a large write waited {worst} cycles, bound {bound}"
    env.finish("large write")

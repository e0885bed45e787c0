"""Reservation wait of a large write against a flood of small ones."""

import collections

import cocotb

from reseq_env import FLOOR, NP, P
from test_reseq import all_rooms, make_env

# Cycles from a TLP's release to its space in the accounting
RETURN = 2


def worst_bound(env, t_rel, t_try):
    """Reservation wait bound of the specification, from the observed release and try times."""
    n = env.num_ports
    return (n + 1) * (t_rel + t_try) + 2 * n - 1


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

    # Measure each large write's wait from its first request and the gaps between its tries
    tries = collections.defaultdict(list)
    for cycle, src, tlp, _ in env.request_log:
        if src == 0 and tlp.cls == P:
            tries[tlp.index].append(cycle)
    waits = []
    t_try = 0
    for tlp in writes:
        cycles = sorted(tries[tlp.index])
        if tlp.granted_at is None or not cycles:
            continue
        waits.append(tlp.granted_at - cycles[0])
        for before, after in zip(cycles, cycles[1:]):
            t_try = max(t_try, after - before)

    # Open the reads' queue and let everything leave
    env.tx_cap[0][NP] = 64
    await env.drain(40000, "large write")
    # The held reads leave only once their queue opens, so only posted TLPs give T_rel
    posted = [t for stream in env.streams.values() if stream.cls == P for t in stream.tlps]
    t_rel = max(t.released_at - t.granted_at for t in posted) + RETURN
    bound = worst_bound(env, t_rel, t_try)
    worst = max(waits) if waits else None
    dut._log.info("large writes: %d granted, wait median %s, worst %s cycles", len(waits),
                  sorted(waits)[len(waits) // 2] if waits else None, worst)
    dut._log.info("observed T_rel %d and T_try %d cycles give a bound of %d cycles", t_rel,
                  t_try, bound)
    assert len(waits) == len(writes), f"{len(writes) - len(waits)} large writes never granted"
    assert worst <= bound, f"a large write waited {worst} cycles, bound {bound}"
    env.finish("large write")

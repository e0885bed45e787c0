"""Unit tests of the egress reorder buffer."""

import os

import cocotb

from reseq_env import CPL, FLOOR, NP, P, PLANE_CREDITS, WINDOW, Env


def make_env(dut, seed_offset=0):
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1")) * 1000 + seed_offset
    ports = int(os.environ.get("RESEQ_PORTS", "16"))
    planes = int(os.environ.get("RESEQ_PLANES", "4"))
    env = Env(dut, seed, num_ports=ports, num_planes=planes, port_id=ports - 1)
    dut._log.info("seed %d, shared pool %d cells, caps %d (posted, completions) and %d (NP)",
                  seed, env.shared, env.cap, env.np_cap)
    return env


def all_rooms(env, cap, drain):
    for vc in range(2):
        for cls in range(3):
            env.tx_cap[vc][cls] = cap
            env.tx_drain[vc][cls] = drain


@cocotb.test()
async def test_latency_and_rate(dut):
    """Idle latency of one TLP, then release rate with ample room downstream."""
    env = make_env(dut, 12)
    await env.start()
    all_rooms(env, 512, 64)
    env.gap_rate = 0.0
    env.plane_delay = (0, 0)
    single = env.add_tlp(0, 0, P, 1)
    await env.drain(200, "idle latency")
    latency = single.first_out - single.last_in
    dut._log.info("idle: last cell in to first cell out %d cycles", latency)
    assert latency <= 8, f"idle latency {latency} cycles"

    # Fill the buffer with no room downstream, then open every queue and time the drain
    for ncells, label in ((1, "1-cell"), (9, "9-cell")):
        all_rooms(env, 0, 0)
        for index in range(400 // ncells):
            env.add_tlp(index % env.num_ports, (index // env.num_ports) % 2, P, ncells)
        await env.run(300)
        held = env.granted_count - env.released
        start_tlps, start_cells, start = env.released, env.cells_out, env.cycle
        all_rooms(env, 512, 64)
        while env.released - start_tlps < held:
            await env.step(requests=False)
        span = env.cycle - start
        dut._log.info("%s writes: %d held TLPs left in %d cycles, %.2f TLPs and %.2f cells a "
                      "cycle", label, held, span, held / span,
                      (env.cells_out - start_cells) / span)
        await env.drain(4000, label)

    # Offer traffic on every plane and report what goes through
    env.gap_rate = 0.0
    for index in range(3000 // 9):
        env.add_tlp(index % env.num_ports, index % 2, P, 9)
    await env.run(200)
    start_cells, start_in, start = env.cells_out, env.cells_in, env.cycle
    await env.run(400)
    span = env.cycle - start
    dut._log.info("9-cell writes from every source: %.2f cells a cycle in, %.2f out",
                  (env.cells_in - start_in) / span, (env.cells_out - start_cells) / span)
    await env.drain(20000, "9-cell stream")
    env.finish("latency and rate")


@cocotb.test()
async def test_random_traffic(dut):
    """Random streams from every source over four planes, out of order, with backpressure."""
    env = make_env(dut, 1)
    await env.start()
    env.add_random(1500, ro_rate=0.2, ido_rate=0.2)
    for phase in range(4):
        all_rooms(env, 24 + 16 * phase, 1 + phase)
        await env.run(400)
        dut._log.info("phase %d: %d granted, %d released", phase, env.granted_count, env.released)
    all_rooms(env, 128, 8)
    await env.drain(6000, "random traffic")
    env.finish("random traffic")


@cocotb.test()
async def test_out_of_order_planes(dut):
    """A few streams spread over four planes with long and uneven plane delays."""
    env = make_env(dut, 2)
    await env.start()
    env.plane_delay = (0, 40)
    env.gap_rate = 0.3
    all_rooms(env, 96, 8)
    env.add_random(800, sources=[0, env.num_ports // 2, env.num_ports - 1], vcs=(0,),
                   ro_rate=0.0, ido_rate=0.0)
    await env.drain(8000, "out-of-order planes")
    env.finish("out-of-order planes")


@cocotb.test()
async def test_ro_passes_stuck_write(dut):
    """A write stuck on a busy plane while relaxed-ordering writes pass it on other planes."""
    env = make_env(dut, 3)
    await env.start()
    all_rooms(env, 128, 8)
    stuck = env.add_tlp(2, 0, P, 2, plane=0)
    for _ in range(200):
        env.add_tlp(2, 0, P, 1, ro=1, plane=env.rng.randrange(1, env.num_planes))
    env.plane_stall[0] = 150
    await env.run(140)
    early = env.released
    ahead = max(t.index for t in env.streams[(2, 0, P)].tlps[:env.streams[(2, 0, P)].granted])
    dut._log.info("while the write waits: %d RO writes released, highest granted %d",
                  early, ahead)
    assert stuck.released_at is None, "the stuck write left before its plane delivered it"
    assert early >= 32, "relaxed-ordering writes did not pass the stuck write"
    assert ahead < WINDOW, f"granted {ahead} while the write at 0 was not released"
    await env.drain(3000, "RO passing")
    env.finish("RO passing")


@cocotb.test()
async def test_ido_passes_stuck_write(dut):
    """IDO writes of other requesters pass a stuck write while their ID barrier is behind F."""
    env = make_env(dut, 4)
    await env.start()
    all_rooms(env, 128, 8)
    env.add_tlp(3, 1, P, 2, ido=1, rid=0x0100, plane=0)
    others = []
    for index in range(120):
        rid = 0x0100 + (index % 8)
        others.append(env.add_tlp(3, 1, P, 1, ido=1, rid=rid, plane=env.rng.randrange(1, env.num_planes)))
    env.plane_stall[0] = 150
    await env.run(140)
    may_pass = {t.key for t in others if t.id_barrier == 0}
    passed = {t.key for t in others if t.released_at is not None}
    dut._log.info("while the write waits: %d IDO writes released, %d had no earlier write of "
                  "their ID class", len(passed), len(may_pass))
    assert passed == may_pass, "IDO writes released early do not match their ID barriers"
    assert len(may_pass) == 7, "test set-up should give seven other ID classes"
    await env.drain(3000, "IDO passing")
    env.finish("IDO passing")


@cocotb.test()
async def test_barrier_latched_far_behind(dut):
    """Reads held by a full NP queue while posted writes run 3,000 past their barrier."""
    env = make_env(dut, 5)
    await env.start()
    all_rooms(env, 128, 8)
    env.tx_cap[0][NP] = 0
    for _ in range(10):
        env.add_tlp(1, 0, P, 1, plane=env.rng.randrange(env.num_planes))
    reads = [env.add_tlp(1, 0, NP, 1, plane=0) for _ in range(3)]
    for _ in range(3100):
        env.add_tlp(1, 0, P, 1, plane=env.rng.randrange(env.num_planes))
    env.gap_rate = 0.0
    env.plane_delay = (0, 2)
    while env.frontier[(1, 0)] < 3100:
        await env.step()
        if env.cycle > 20000:
            env.error("posted writes did not pass the held reads")
            break
    dut._log.info("frontier %d, read barriers %s, none released: %s", env.frontier[(1, 0)],
                  [r.barrier for r in reads], all(r.released_at is None for r in reads))
    env.tx_cap[0][NP] = 64
    await env.drain(400, "reads after 3,000 writes")
    env.finish("barrier latch")


@cocotb.test()
async def test_barrier_of_read_held_on_plane(dut):
    """A read granted with no posted write outstanding waits on a plane while 2,200 writes pass."""
    env = make_env(dut, 13)
    await env.start()
    all_rooms(env, 128, 8)
    env.gap_rate = 0.0
    env.plane_delay = (0, 1)
    read = env.add_tlp(2, 0, NP, 1, plane=0)
    env.plane_stall[0] = 1 << 30
    await env.run(20)
    assert read.granted_at is not None, "the read was not granted"
    for _ in range(2200):
        env.add_tlp(2, 0, P, 1, plane=env.rng.randrange(1, env.num_planes))
    while env.frontier[(2, 0)] < 2200:
        await env.step()
        if env.cycle > 20000:
            env.error("posted writes did not pass the held read")
            break
    dut._log.info("frontier %d, %d past the read's barrier %d; plane 0 restarts",
                  env.frontier[(2, 0)], env.frontier[(2, 0)] - read.barrier, read.barrier)
    env.plane_stall[0] = env.cycle
    await env.drain(400, "read held on a plane")
    env.finish("read held on a plane")


@cocotb.test()
async def test_sequence_wrap(dut):
    """Posted and completion streams of one domain run past 4,096 on every plane."""
    env = make_env(dut, 6)
    await env.start()
    all_rooms(env, 256, 16)
    env.gap_rate = 0.05
    for index in range(4400):
        env.add_tlp(3, 1, P, 1, ro=int(index % 7 == 0))
        if index % 2 == 0:
            env.add_tlp(3, 1, CPL, 1)
    await env.drain(20000, "sequence wrap")
    env.finish("sequence wrap")


@cocotb.test()
async def test_near_full_banks(dut):
    """Fill every floor and the shared pool, then deliver and release on all planes at once."""
    env = make_env(dut, 7)
    await env.start()
    all_rooms(env, 0, 0)
    env.gap_rate = 0.0
    env.plane_delay = (0, 0)
    for src in range(env.num_ports):
        for _ in range(30):
            env.add_tlp(src, env.rng.randrange(2), env.rng.choice((P, CPL)),
                        env.rng.choice((1, 2, 3, 9)))
    await env.run(600)
    held = sum(env.floor_used) + env.shared_used
    dut._log.info("reserved cells with no room downstream: %d floor, %d shared", sum(env.floor_used),
                  env.shared_used)
    assert held >= env.num_ports * FLOOR - 8 * env.num_ports, "buffer did not fill"
    all_rooms(env, 16, 0)
    for round_number in range(6):
        for vc in range(2):
            for cls in range(3):
                env.tx_drain[vc][cls] = 2
        await env.run(150)
        for vc in range(2):
            for cls in range(3):
                env.tx_drain[vc][cls] = 0
        await env.run(150)
        dut._log.info("round %d: %d released, %d cells reserved", round_number, env.released,
                      sum(env.floor_used) + env.shared_used)
    all_rooms(env, 128, 8)
    await env.drain(8000, "near-full banks")
    env.finish("near-full banks")


@cocotb.test()
async def test_large_tlp_not_starved(dut):
    """A 9-cell write competes with 1-cell writes for a nearly full output queue."""
    env = make_env(dut, 9)
    await env.start()
    all_rooms(env, 128, 8)
    env.tx_cap[0][P] = 12
    env.tx_drain[0][P] = 1
    large = []
    for round_number in range(40):
        for src in range(3, env.num_ports):
            env.add_tlp(src, 0, P, 1)
        large.append(env.add_tlp(2, 0, P, 9))
    await env.drain(20000, "large TLP")
    # Bound the wait by round-robin service: source 2 can hold its floor and half the pool
    # of 9-cell writes ahead of a write, and each of its turns lets one 1-cell write of every
    # other source go first, all through a queue that drains one cell a cycle
    senders = env.num_ports - 3
    ahead = (FLOOR + env.cap) // 9 + 2
    bound = ahead * (9 + senders)
    worst = max(t.released_at - t.granted_at for t in large)
    dut._log.info("9-cell writes: worst grant-to-release %d cycles, bound %d", worst, bound)
    assert worst < bound, f"a 9-cell write waited {worst} cycles"
    env.finish("large TLP")


@cocotb.test()
async def test_claimant_keeps_large_write_moving(dut):
    """Source 0's floor is full of held reads while 1-cell writes flood the shared pool."""
    env = make_env(dut, 10)
    await env.start()
    all_rooms(env, 128, 8)
    env.tx_cap[0][NP] = 0
    for _ in range(FLOOR):
        env.add_tlp(0, 0, NP, 1)
    await env.run(100)
    writes = [env.add_tlp(0, 0, P, 9) for _ in range(20)]
    for _ in range(200):
        for src in range(1, env.num_ports):
            env.add_tlp(src, 0, P, 1)
    env.tx_drain[0][P] = 2
    await env.run(3000)
    moved = [t for t in writes if t.released_at is not None]
    dut._log.info("source 0: %d of %d 9-cell writes released under the flood", len(moved),
                  len(writes))
    assert len(moved) >= 5, "source 0's large writes were starved"
    env.tx_cap[0][NP] = 64
    await env.drain(20000, "claimant")
    env.finish("claimant")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with TLPs in every stage, then traffic from the first cycle after reset."""
    env = make_env(dut, 11)
    await env.start()
    all_rooms(env, 48, 4)
    env.add_random(600, ro_rate=0.1, ido_rate=0.1)
    await env.run(300)
    dut._log.info("before reset: %d granted, %d released", env.granted_count, env.released)
    await env.reset(6)
    all_rooms(env, 64, 8)
    env.add_random(400, ro_rate=0.1, ido_rate=0.1)
    await env.drain(8000, "after reset")
    env.finish("reset")


@cocotb.test()
async def test_writers_wait_near_full(dut):
    """Park most of the buffer behind closed queues, the floors in one half of the banks, then
    run a full-rate flow through the other half, so that writes wait for the few free cells."""
    env = make_env(dut, 13)
    await env.start()
    env.gap_rate = 0.0
    env.plane_delay = (0, 0)
    all_rooms(env, 0, 0)
    await env.park_in_half_the_banks()
    held = sum(env.floor_used) + env.shared_used
    dut._log.info("parked %d cells behind closed queues", held)
    assert held >= 430, f"only {held} cells parked"

    # Run posted writes on VC 0 through the cells left, with the output queue taking cells in
    # bursts, so that the buffer fills while it waits and then reads and writes at full rate
    env.tx_cap[0][P] = 512
    env.tx_drain[0][P] = 64
    env.tx_ready_burst = (24, 24)
    pauses = env.pauses
    for index in range(1500):
        env.add_tlp(index % env.num_ports, 0, P, 9)
    for round_number in range(6):
        await env.run(200)
        dut._log.info("round %d: %d cells reserved, %d released, %d write waits, "
                      "%d reads lost to writes", round_number,
                      sum(env.floor_used) + env.shared_used, env.released, env.write_waits,
                      env.reads_lost)
    env.tx_ready_burst = None
    all_rooms(env, 128, 16)
    await env.drain(20000, "writers wait")
    dut._log.info("fewest free cells %d, writes waited %d plane-cycles, %d reads lost their "
                  "bank to a waiting write, planes paused %d plane-cycles", env.min_free,
                  env.write_waits, env.reads_lost, env.pauses - pauses)
    assert env.min_free <= 16, f"buffer never came near full ({env.min_free} cells free)"
    assert env.write_waits > 0, "no write waited for a bank"
    env.finish("writers wait")


@cocotb.test()
async def test_paused_plane_connection(dut):
    """Plane 0 gets no credits back for a while and pauses mid-TLP, then resumes."""
    env = make_env(dut, 14)
    await env.start()
    env.gap_rate = 0.0
    env.plane_delay = (0, 0)
    all_rooms(env, 128, 16)
    env.plane_choice = lambda tlp: tlp.index % env.num_planes
    for index in range(600):
        env.add_tlp(index % 4, 0, P, 9 if index % 3 else 1, ro=int(index % 11 == 0))
    await env.run(100)
    env.credit_hold[0] = env.cycle + 300
    await env.run(300)
    paused = env.pauses
    dut._log.info("plane 0 held without credits for 300 cycles: %d paused plane-cycles, "
                  "%d released", paused, env.released)
    assert paused >= 250, f"plane 0 paused only {paused} cycles"
    env.credit_delay = [(0, 6), (0, 0), (0, 3), (0, 0)][: env.num_planes]
    await env.drain(20000, "paused connection")
    assert env.credits == [PLANE_CREDITS] * env.num_planes, f"credits lost: {env.credits}"
    env.finish("paused connection")


@cocotb.test()
async def test_output_not_ready(dut):
    """Random traffic while the output queue takes cells in only some cycles."""
    env = make_env(dut, 15)
    await env.start()
    env.tx_ready_rate = 0.5
    all_rooms(env, 96, 8)
    env.add_random(1000, ro_rate=0.2, ido_rate=0.2)
    await env.drain(20000, "output not ready")
    dut._log.info("output stalled %d cycles", env.tx_stalls)
    env.finish("output not ready")


class NoBankMeeting(Exception):
    """The stimulus ran clean but no write waited for a bank that a read held."""


@cocotb.test()
async def test_reads_meet_writes_on_bank(dut):
    """Park the floors in one half of the banks and three shared caps in the other, then run
    1-cell and 9-cell writes on every plane through that half with the output always ready,
    so that the copy reads the banks that the planes write."""
    env = make_env(dut, 16)
    await env.start()
    env.gap_rate = 0.0
    env.plane_delay = (0, 0)
    all_rooms(env, 0, 0)
    await env.park_in_half_the_banks()
    held = sum(env.floor_used) + env.shared_used
    dut._log.info("parked %d cells behind closed queues", held)

    # Flood posted VC 0 on every plane, the output queue taking cells every cycle
    env.tx_cap[0][P] = 512
    env.tx_drain[0][P] = 64
    env.plane_choice = lambda tlp: tlp.index % env.num_planes
    pauses = env.pauses
    for index in range(2000):
        env.add_tlp(index % env.num_ports, 0, P, 1 + 8 * int(index % 5 == 0))
    for round_number in range(4):
        await env.run(250)
        dut._log.info("round %d: %d released, %d write waits, %d reads lost to writes, %d "
                      "cycles with both, fewest free cells %d", round_number, env.released,
                      env.write_waits, env.reads_lost, env.meetings, env.min_free)
    all_rooms(env, 128, 16)
    await env.drain(30000, "reads meet writes")
    dut._log.info("writes waited %d plane-cycles, %d reads lost their bank to a waiting write, "
                  "%d cycles with both, planes paused %d plane-cycles", env.write_waits,
                  env.reads_lost, env.meetings, env.pauses - pauses)
    env.finish("reads meet writes")
    if env.write_waits == 0 or env.reads_lost == 0:
        raise NoBankMeeting(f"{env.write_waits} write waits, {env.reads_lost} reads lost")

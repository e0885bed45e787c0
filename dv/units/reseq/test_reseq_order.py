"""Release rate of one stream through the reorder buffer."""

import os

import cocotb

from reseq_env import P, Env

# Held TLPs of one stream, more than its floor and posted cap let in at once
STREAM_TLPS = 160

# TLPs a cycle that one stream must reach: a list releases at least every second cycle, and a
# stream spread over four planes releases one TLP a cycle through its single output queue
ONE_LIST_RATE = 0.5
FOUR_PLANE_RATE = 1.0


def make_env(dut, seed_offset=0):
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1")) * 1000 + seed_offset
    ports = int(os.environ.get("RESEQ_PORTS", "16"))
    planes = int(os.environ.get("RESEQ_PLANES", "4"))
    env = Env(dut, seed, num_ports=ports, num_planes=planes, port_id=ports - 1)
    dut._log.info("seed %d, %d ports, %d planes", seed, ports, planes)
    return env


def set_rooms(env, cap, drain):
    for vc in range(2):
        for cls in range(3):
            env.tx_cap[vc][cls] = cap
            env.tx_drain[vc][cls] = drain


def steady_rate(times):
    """TLPs a cycle over the middle half of the release times."""
    times = sorted(times)
    window = times[len(times) // 4:3 * len(times) // 4]
    if len(window) < 2 or window[-1] == window[0]:
        return 0.0
    return (len(window) - 1) / (window[-1] - window[0])


async def held_drain(env, label, planes):
    """Hold 1-cell writes of one stream with no room downstream, then open the queue."""
    set_rooms(env, 0, 0)
    tlps = [env.add_tlp(3, 0, P, 1, plane=planes[index % len(planes)])
            for index in range(STREAM_TLPS)]
    await env.run(300)
    held = env.granted_count - env.released
    env.log.info("%s: %d TLPs held with the output queue closed", label, held)
    start = env.cycle
    set_rooms(env, 512, 64)
    await env.drain(4000, label)
    times = [tlp.released_at for tlp in tlps if tlp.released_at is not None
             and tlp.released_at > start]
    rate = steady_rate(times)
    env.log.info("%s: %d TLPs out after the queue opened, steady rate %.2f TLPs a cycle",
                 label, len(times), rate)
    return rate


async def streamed(env, label, planes):
    """Offer 1-cell writes of one stream with ample room and no gaps on the planes."""
    set_rooms(env, 512, 64)
    tlps = [env.add_tlp(3, 1, P, 1, plane=planes[index % len(planes)])
            for index in range(STREAM_TLPS)]
    await env.drain(4000, label)
    rate = steady_rate([tlp.released_at for tlp in tlps if tlp.released_at is not None])
    env.log.info("%s: steady rate %.2f TLPs a cycle", label, rate)
    return rate


@cocotb.test()
async def test_one_list_rate(dut):
    """One stream on one plane, so every TLP goes through one list."""
    env = make_env(dut, 40)
    await env.start()
    env.gap_rate = 0.0
    env.plane_delay = (0, 0)
    held = await held_drain(env, "one list, held", [0])
    offered = await streamed(env, "one list, streamed", [0])
    env.finish("one list")
    assert held >= ONE_LIST_RATE, f"one list released {held:.2f} TLPs a cycle when held"
    dut._log.info("one list: %.2f held, %.2f streamed (limit %.2f)", held, offered,
                  ONE_LIST_RATE)


@cocotb.test()
async def test_four_plane_rate(dut):
    """One stream spread over four planes in turn, so its lists take turns."""
    env = make_env(dut, 41)
    await env.start()
    env.gap_rate = 0.0
    env.plane_delay = (0, 0)
    planes = list(range(min(4, env.num_planes)))
    held = await held_drain(env, "four planes, held", planes)
    offered = await streamed(env, "four planes, streamed", planes)
    env.finish("four planes")
    assert held >= FOUR_PLANE_RATE, f"four planes released {held:.2f} TLPs a cycle when held"
    dut._log.info("four planes: %.2f held, %.2f streamed (limit %.2f)", held, offered,
                  FOUR_PLANE_RATE)

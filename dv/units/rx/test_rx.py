"""Receive unit tests: checks, routing, framing, credits, link and core resets."""
import random

import cocotb
from cocotb.triggers import Timer

import rx_model as m
from rx_env import RxEnv

UP = 0
DOWN = 3


def window(port, offset=0x100):
    return ((0x800 + 0x40 * port) << 20) + offset


def pref_window(port, offset=0x40):
    return ((0x10000 + 0x1000 * port) << 20) + offset


def expect_model(env, name, words, action, err):
    """Check the reference model against the routing table before the run."""
    dec = m.decode(words, env.cfg)
    got = m.expect_tlp(name, words, env.cfg, False, True)
    assert (got.action, got.err) == (action, err), \
        f"model gives {name} {m.ACT_NAMES[got.action]}/{got.err}, table says " \
        f"{m.ACT_NAMES[action]}/{err} ({dec})"


async def run_table(env, table):
    for name, words, action, err in table:
        expect_model(env, name, words, action, err)
        dec = m.decode(words, env.cfg)
        vc = (env.cfg.tc_vc >> dec.tc) & 1
        # A TLP larger than the whole advertisement can only come from a faulty partner
        env.send(name, words, ignore_credits=dec.data_credits > m.DATA_LIMIT[vc][dec.cls])
    env.log_each = True
    await env.drain()
    env.log_each = False
    env.check_totals()


async def new_env(dut, cfg, seed=1):
    env = RxEnv(dut, cfg, seed * 1000 + cocotb.RANDOM_SEED)
    await env.start()
    return env


async def change_cfg(env, cfg):
    """Apply new settings while the unit is idle."""
    await env.drain()
    env.cfg = cfg
    env.cfg_pending = True
    await env.run(4)


@cocotb.test()
async def routing_upstream(dut):
    """Every routing case of a TLP entering on the upstream port."""
    cfg = m.standard_cfg(UP, UP)
    cfg.bridges[7].mem_en = False
    cfg.ports_up &= ~(1 << 9)
    env = await new_env(dut, cfg)

    # Latency of a 64-byte completion through an idle unit
    env.send("64-byte completion", m.cpl(0x1100, 16))
    await env.drain()
    f = env.last_desc
    env.log.info("64-byte completion: first cell %d cycles and descriptor %d cycles after its beat",
                 f.first_cell_cycle - f.start_cycle, f.desc_cycle - f.start_cycle)
    assert (f.first_cell_cycle - f.start_cycle, f.desc_cycle - f.start_cycle) == (3, 4)
    F, B, L, U, D = m.ACT_FWD, m.ACT_BCAST, m.ACT_LOCAL, m.ACT_UR, m.ACT_DROP
    N, E_UR, E_CPL, E_POI, E_MAL = m.ERR_NONE, m.ERR_UR, m.ERR_UNEXP_CPL, m.ERR_POISONED, m.ERR_MALFORMED
    table = [
        ("mwr32 to port 1", m.mem_wr(window(1), 4), F, N),
        ("mrd64 to port 5 prefetchable", m.mem_rd(pref_window(5), 16, tc=5), F, N),
        ("mwr64 to port 15 prefetchable, IDO", m.mem_wr(pref_window(15), 64, ido=True, rid=0x1234), F, N),
        ("mwr in upstream window only", m.mem_wr(0x8000_0000, 2), D, E_UR),
        ("mrd in upstream window only", m.mem_rd(0x8000_0000, 2), U, E_UR),
        ("mrd outside upstream windows", m.mem_rd(0x4000_0000, 1), U, E_UR),
        ("mwr to port 7, memory disabled", m.mem_wr(window(7), 1), D, E_UR),
        ("mrd to port 9, link down", m.mem_rd(window(9), 1), U, E_UR),
        ("fetch-add to port 2", m.tlp(2, 0b01100, 1, [0x0100 << 16, window(2)], 1), F, N),
        ("poisoned mwr to port 1", m.mem_wr(window(1), 8, ep=True), F, E_POI),
        ("cpl to bus 0x35", m.cpl(0x3508, 4), F, N),
        ("cpl to downstream bridge 4", m.cpl(0x0220, 1), L, N),
        ("cpl to upstream bridge", m.cpl(0x0100, 1), L, N),
        ("cpl to upstream bridge function 1", m.cpl(0x0101, 1), D, E_CPL),
        ("cpl to downstream bridge 4 function 1", m.cpl(0x0221, 1), D, E_CPL),
        ("cfg1 to bridge 3 function 2", m.cfg(True, 2, 3, func=2), L, N),
        ("cpl to bus 1 device 3", m.cpl(0x0118, 1), D, E_CPL),
        ("cpl to bus 2 device 20", m.cpl(0x02A0, 1), D, E_CPL),
        ("cpl to bus 0", m.cpl(0x0008, 1), D, E_CPL),
        ("cpl to bus 2 device 16", m.cpl(0x0280, 1), D, E_CPL),
        ("cpl to port 9, link down", m.cpl(0x9000, 0), D, E_CPL),
        ("cfg0 read", m.cfg(False, 1, 0), L, N),
        ("cfg0 write", m.cfg(False, 1, 0, write=True), L, N),
        ("cfg1 to bridge 3", m.cfg(True, 2, 3), L, N),
        ("cfg1 to bus 2 device 0", m.cfg(True, 2, 0), U, E_UR),
        ("cfg1 to bus 2 device 20", m.cfg(True, 2, 20, write=True), U, E_UR),
        ("cfg1 to bus 2 device 16", m.cfg(True, 2, 16), U, E_UR),
        ("cfg1 to bus 2 device 15", m.cfg(True, 2, 15), L, N),
        ("cfg1 to port 3 secondary, rewritten", m.cfg(True, 0x30, 0, write=True), F, N),
        ("cfg1 to port 3 subordinate", m.cfg(True, 0x31, 0), F, N),
        ("cfg1 outside the bus range", m.cfg(True, 0, 0), U, E_UR),
        ("cfg1 to a bus below no port", m.cfg(True, 5, 0), U, E_UR),
        ("io read", m.io_rd(0x1000), U, E_UR),
        ("message to root", m.msg(m.MR_TO_ROOT, m.CODE_ERR_COR), D, E_UR),
        ("pme turn-off broadcast", m.msg(m.MR_BCAST, m.CODE_PME_TURN_OFF), B, N),
        ("set slot power limit", m.msg(m.MR_LOCAL, m.CODE_SET_SLOT_POWER, ndw=1), L, N),
        ("pme-to-ack on the upstream port", m.msg(m.MR_GATHER, m.CODE_PME_TO_ACK), D, E_UR),
        ("reserved routing message", m.msg(6, 0x40), L, N),
        ("vendor type 1 to port 4", m.msg(m.MR_ID, m.CODE_VENDOR_1, target=0x4100, ndw=2), F, N),
        ("vendor type 1 to bridge 5", m.msg(m.MR_ID, m.CODE_VENDOR_1, target=0x0228, ndw=2), L, N),
        ("vendor type 1, local routing", m.msg(m.MR_LOCAL, m.CODE_VENDOR_1, ndw=1), D, N),
        ("vendor type 0 to port 6", m.msg(m.MR_ID, m.CODE_VENDOR_0, target=0x6000), F, N),
        ("address message to port 6", m.msg(m.MR_ADDR, 0x40, addr=window(6)), F, N),
        ("intx from the upstream port", m.msg(m.MR_LOCAL, m.CODE_ASSERT_INTA), D, E_MAL),
    ]
    decoy = m.mem_wr(window(1), 40)
    decoy[16:19] = [m.dw0(0, 0b00101, 1), 0x0100_000F, 0x30 << 24]
    table.append(("write whose second segment looks like a Type 1 header", decoy, F, N))
    await run_table(env, table)

    # Upstream bridge memory space disabled
    cfg2 = m.standard_cfg(UP, UP)
    cfg2.bridges[UP].mem_en = False
    await change_cfg(env, cfg2)
    await run_table(env, [
        ("mwr with upstream memory disabled", m.mem_wr(window(1), 4), D, E_UR),
        ("cfg1 still forwarded", m.cfg(True, 0x20, 0), F, N),
        ("cpl still forwarded", m.cpl(0x2000, 2), F, N),
    ])

    # Every downstream link down
    cfg3 = m.standard_cfg(UP, UP)
    cfg3.ports_up = 1 << UP
    await change_cfg(env, cfg3)
    await run_table(env, [
        ("broadcast with no downstream link up", m.msg(m.MR_BCAST, m.CODE_PME_TURN_OFF), D, N),
        ("mwr to a port whose link is down", m.mem_wr(window(1), 4), D, E_UR),
    ])
    env.log.info("routing on the upstream port: %d TLPs checked", env.stats["tlps"])


@cocotb.test()
async def routing_downstream(dut):
    """Every routing case of a TLP entering on a downstream port."""
    cfg = m.standard_cfg(DOWN, UP)
    env = await new_env(dut, cfg, seed=2)
    F, L, U, D = m.ACT_FWD, m.ACT_LOCAL, m.ACT_UR, m.ACT_DROP
    N, E_UR, E_CPL = m.ERR_NONE, m.ERR_UR, m.ERR_UNEXP_CPL
    table = [
        ("mwr to the host", m.mem_wr(0x4000_0000, 16), F, N),
        ("mwr64 to the host", m.mem_wr(0x40_0000_0000, 16, ro=True), F, N),
        ("mrd to port 5", m.mem_rd(window(5), 1), F, N),
        ("mwr to port 12 prefetchable", m.mem_wr(pref_window(12), 2), F, N),
        ("mrd to the own window", m.mem_rd(window(DOWN), 1), U, E_UR),
        ("mwr to the own prefetchable window", m.mem_wr(pref_window(DOWN), 1), D, E_UR),
        ("mwr in upstream window only", m.mem_wr(0x8000_0000, 1), D, E_UR),
        ("cpl to the root", m.cpl(0x0000, 16), F, N),
        ("cpl to the own bus range", m.cpl(0x3500, 1), D, E_CPL),
        ("cpl to port 5", m.cpl(0x5500, 1), F, N),
        ("cpl to bus 2 device 0", m.cpl(0x0200, 1), D, E_CPL),
        ("cpl to the upstream bridge", m.cpl(0x0100, 1), L, N),
        ("cpl to bridge 9", m.cpl(0x0248, 1), L, N),
        ("cpl to bridge 9 function 7", m.cpl(0x024F, 1), D, E_CPL),
        ("cpl to upstream bridge function 2, to the root", m.cpl(0x0102, 1), F, N),
        ("cfg0 on a downstream port", m.cfg(False, 0, 0), U, E_UR),
        ("cfg1 on a downstream port", m.cfg(True, 0x50, 0, write=True), U, E_UR),
        ("err_cor to the root", m.msg(m.MR_TO_ROOT, m.CODE_ERR_COR), F, N),
        ("assert intA", m.msg(m.MR_LOCAL, m.CODE_ASSERT_INTA), F, N),
        ("deassert intD", m.msg(m.MR_LOCAL, m.CODE_ASSERT_INTA + 7), F, N),
        ("pme-to-ack to the upstream port", m.msg(m.MR_GATHER, m.CODE_PME_TO_ACK), F, N),
        ("broadcast from below", m.msg(m.MR_BCAST, m.CODE_PME_TURN_OFF), D, E_UR),
        ("vendor type 1, local routing", m.msg(m.MR_LOCAL, m.CODE_VENDOR_1, ndw=1), D, N),
        ("vendor type 1 to the root", m.msg(m.MR_ID, m.CODE_VENDOR_1, target=0x0000), F, N),
        ("message to the own range", m.msg(m.MR_ID, 0x7E, target=0x3000), D, E_UR),
        ("mrd, posted-free class check", m.mem_rd(0x4000_0000, 64, tc=7), F, N),
    ]
    await run_table(env, table)

    # Inter-switch role, bus master disabled, upstream link down
    cfg2 = m.standard_cfg(DOWN, UP)
    cfg2.roles[DOWN] = m.ROLE_ISW
    cfg2.bridges[DOWN].bme = False
    cfg2.ports_up &= ~1
    await change_cfg(env, cfg2)
    await run_table(env, [
        ("vendor type 1 on an inter-switch port", m.msg(m.MR_LOCAL, m.CODE_VENDOR_1, ndw=1), L, N),
        ("mwr with bus master disabled", m.mem_wr(window(5), 1), D, E_UR),
        ("mrd with bus master disabled", m.mem_rd(window(5), 1), U, E_UR),
        ("cpl to port 5 still forwarded", m.cpl(0x5500, 1), F, N),
        ("cpl to the root, link down", m.cpl(0x0000, 1), D, E_CPL),
        ("message to the root, link down", m.msg(m.MR_TO_ROOT, m.CODE_ERR_COR), D, E_UR),
        ("pme-to-ack, upstream link down", m.msg(m.MR_GATHER, m.CODE_PME_TO_ACK), D, E_UR),
    ])
    env.log.info("routing on a downstream port: %d TLPs checked", env.stats["tlps"])


@cocotb.test()
async def routing_upstream_port5(dut):
    """Routing with the upstream role on port 5, seen from both sides."""
    cfg = m.standard_cfg(5, 5)
    cfg.bridges[0].sec, cfg.bridges[0].sub = 3, 15
    env = await new_env(dut, cfg, seed=9)
    F, L, U, D = m.ACT_FWD, m.ACT_LOCAL, m.ACT_UR, m.ACT_DROP
    N, E_UR, E_CPL = m.ERR_NONE, m.ERR_UR, m.ERR_UNEXP_CPL
    await run_table(env, [
        ("cfg1 to bridge 0", m.cfg(True, 2, 0), L, N),
        ("cfg1 to bus 2 device 5", m.cfg(True, 2, 5), U, E_UR),
        ("cfg1 to bus 2 device 16", m.cfg(True, 2, 16), U, E_UR),
        ("cfg1 to port 0 secondary, rewritten", m.cfg(True, 3, 0, write=True), F, N),
        ("mwr to port 0", m.mem_wr(window(0), 4), F, N),
        ("cpl to port 0", m.cpl(0x0700, 1), F, N),
        ("broadcast skips the upstream port", m.msg(m.MR_BCAST, m.CODE_PME_TURN_OFF), m.ACT_BCAST, N),
    ])
    cfg2 = m.standard_cfg(0, 5)
    cfg2.bridges[0].sec, cfg2.bridges[0].sub = 3, 15
    await change_cfg(env, cfg2)
    await run_table(env, [
        ("mwr from port 0 to the host", m.mem_wr(0x4000_0000, 4), F, N),
        ("cpl from port 0 to its own range", m.cpl(0x0700, 1), D, E_CPL),
        ("assert intB from port 0", m.msg(m.MR_LOCAL, m.CODE_ASSERT_INTA + 1), F, N),
        ("mrd from port 0 to port 1", m.mem_rd(window(1), 4, ido=True, rid=0x0700), F, N),
    ])
    env.log.info("upstream port 5: %d TLPs checked", env.stats["tlps"])


@cocotb.test()
async def malformed(dut):
    """Format, type, length, payload size, digest and prefix checks."""
    cfg = m.standard_cfg(UP, UP)
    env = await new_env(dut, cfg, seed=3)
    D, U, F = m.ACT_DROP, m.ACT_UR, m.ACT_FWD
    MAL, N = m.ERR_MALFORMED, m.ERR_NONE
    w1 = window(1)
    short = m.mem_wr(w1, 8)[:-4]
    long_ = m.mem_wr(w1, 4) + [1, 2]
    table = [
        ("deprecated TCfgRd type", m.tlp(0, 0b11011, 1, [0, 0]), D, MAL),
        ("tlp prefix", [0x9000_0000] + m.mem_wr(w1, 1), D, MAL),
        ("reserved fmt 101", m.tlp(5, 0, 1, [0, 0, w1]), D, MAL),
        ("locked read with data", m.tlp(2, 1, 1, [0, w1], 1), D, MAL),
        ("message with a 3-dword header", m.tlp(0, 0b10100, 0, [0x20, 0]), D, MAL),
        ("completion with a 4-dword header", m.tlp(1, 0b01010, 0, [0, 0, 0]), D, MAL),
        ("fetch-add without data", m.tlp(0, 0b01100, 1, [0, w1]), D, MAL),
        ("cfg0 with length 2", m.tlp(0, 0b00100, 2, [0, 1 << 24]), D, MAL),
        ("io with length 0", m.tlp(0, 0b00010, 0, [0, 0x100]), D, MAL),
        ("mwr over 256 bytes", m.mem_wr(w1, 65), D, MAL),
        ("mwr with length 0", m.tlp(2, 0, 0, [0, w1], 8), D, MAL),
        ("mwr of 256 bytes", m.mem_wr(w1, 64), F, N),
        ("mwr short of its length", short, D, MAL),
        ("mwr longer than its length", long_, D, MAL),
        ("mwr with digest", m.mem_wr(w1, 4, td=True), F, N),
        ("mwr with TD and no digest", m.mem_wr(w1, 4, td=True)[:-1], D, MAL),
        ("mrd with a stray dword", m.mem_rd(w1, 4) + [7], D, MAL),
        ("cpl with digest", m.cpl(0x1100, 2, td=True), F, N),
    ]
    await run_table(env, table)

    # 128-byte Max_Payload_Size
    cfg2 = m.standard_cfg(UP, UP)
    cfg2.bridges[UP].mps = 0
    await change_cfg(env, cfg2)
    await run_table(env, [
        ("mwr of 128 bytes at mps 128", m.mem_wr(w1, 32), F, N),
        ("mwr of 132 bytes at mps 128", m.mem_wr(w1, 33), D, MAL),
        ("cpl of 256 bytes at mps 128", m.cpl(0x1100, 64), D, MAL),
        ("mrd of 512 bytes at mps 128", m.mem_rd(w1, 128), F, N),
    ])
    env.log.info("malformed checks: %d TLPs, %d errors", env.stats["tlps"], env.stats["errors"])


@cocotb.test()
async def cut_and_missing_end(dut):
    """Overlong TLPs are cut at their allowance, a TLP without end is cut at its last cell."""
    cfg = m.standard_cfg(UP, UP)
    env = await new_env(dut, cfg, seed=4)
    w1 = window(1)
    env.send("overlong write, allowance 2", m.tlp(2, 0, 1, [0, w1], payload=40))
    env.send("read carrying data, allowance 1", m.tlp(0, 0, 1, [0, w1], payload=20))
    env.send("overlong 256-byte write, allowance 9", m.tlp(2, 0, 64, [0, w1], payload=100))
    env.send("good write after the cuts", m.mem_wr(w1, 16))
    await env.drain()

    # Lost end found in segment 0 (cell held back) and in segment 1. Length 64 keeps the
    # allowance at 9 cells, so these TLPs are closed by the next start, not cut.
    def unended(ndw):
        return m.tlp(2, 0, 64, [0, w1], payload=ndw)

    env.send("no end, two segments", unended(20), has_end=False)
    env.send("next start in segment 0", m.mem_wr(w1, 2))
    env.send("no end, two segments from segment 1", unended(20), has_end=False)
    env.send("next start in segment 1", m.mem_rd(w1, 1))
    env.send("no end, one segment in segment 0", unended(4), has_end=False)
    env.send("start right after it", m.cpl(0x1100, 1))
    env.send("no end, three segments from segment 0", unended(40), has_end=False)
    env.send("next start in segment 1 again", m.mem_rd(w1, 1))
    await env.drain()
    assert env.stats["lost_end_seg0"] >= 1 and env.stats["lost_end_seg1"] >= 3, env.stats

    # Three ends and five cells in one beat, then three ends in three cells
    env.send("no end before two short TLPs", unended(24), has_end=False)
    env.send("two cells", m.mem_wr(w1, 12))
    env.send("two more cells", m.mem_wr(w1, 13))
    env.send("no end before two reads", unended(24), has_end=False)
    env.send("one-cell read", m.mem_rd(w1, 1))
    env.send("second one-cell read", m.mem_rd(w1, 2))
    env.send("trailing read", m.mem_rd(w1, 1))
    await env.drain()

    # A fifth cell waits while the next beat brings two one-cell TLPs
    env.send("three segments", m.mem_wr(w1, 40))
    env.send("two cells after it", m.mem_wr(w1, 13))
    env.send("one cell", m.mem_rd(w1, 1))
    env.send("one more cell", m.mem_rd(w1, 1))
    env.send("and another", m.mem_rd(w1, 1))
    await env.drain()

    # Lost end at the link going down
    env.gap_prob = 0.7
    env.send("long write cut by the link", m.mem_wr(w1, 64))
    while env.cur is None or env.cur.sent < 2:
        await env.step()
    env.link = False
    await env.run(30)
    env.gap_prob = 0.0
    env.link = True
    await env.run(2)
    env.send("write after the link returns", m.mem_wr(w1, 4))
    await env.drain()
    env.check_totals()
    env.log.info("cuts and lost ends: %d TLPs, %d errors", env.stats["tlps"], env.stats["errors"])


def random_tlp(rng, cfg, bad_prob=0.0):
    """A TLP from the upstream port's point of view, mostly well formed."""
    mps_dw = cfg.mps_bytes // 4
    tc = rng.randrange(8)
    kw = {"tc": tc, "ro": rng.random() < 0.2, "ido": rng.random() < 0.2}
    port = rng.choice([p for p in range(1, 16)])
    size = rng.choice([1, 2, 3, 4, 8, 13, 16, 29, 32, mps_dw, mps_dw])
    rid = rng.randrange(1 << 16)
    kind = rng.randrange(9)
    if kind <= 2:
        addr = window(port, rng.randrange(1 << 18) * 4) if rng.random() < 0.5 else \
            pref_window(port, rng.randrange(1 << 18) * 4)
        words = m.mem_wr(addr, size, rid=rid, **kw)
        name = f"mwr{size}"
    elif kind <= 4:
        words = m.mem_rd(window(port, 0x40), size, rid=rid, **kw)
        name = "mrd"
    elif kind <= 6:
        words = m.cpl(port << 12 | rng.randrange(0x1000), rng.choice([0, size]), **kw)
        name = "cpl"
    elif kind == 7:
        words = m.msg(rng.choice([m.MR_LOCAL, m.MR_GATHER, m.MR_BCAST]), 0x40, ndw=rng.choice([0, 1, 4]))
        name = "msg"
    else:
        words = m.cfg(True, rng.choice([port << 4, 2, (port << 4) + 1]), rng.randrange(4),
                      write=rng.random() < 0.5)
        name = "cfg1"
    if rng.random() < bad_prob:
        words = words + [0xBAD] if rng.random() < 0.5 else words[:-1]
        name += " bad length"
    return name, words


async def random_run(env, rng, count, bad_prob):
    for i in range(count):
        name, words = random_tlp(rng, env.cfg, bad_prob)
        pick = rng.random()
        if pick < bad_prob / 2:
            env.send(f"#{i} unended", m.tlp(2, 0, 64, [0, window(1)], payload=rng.randrange(1, 60)),
                     has_end=False)
        elif pick < bad_prob:
            env.send(f"#{i} overlong", m.tlp(2, 0, rng.randrange(1, 16), [0, window(1)],
                                             payload=rng.randrange(20, 120)))
        else:
            env.send(f"#{i} {name}", words)
        if i % 50 == 49:
            await env.run(rng.randrange(20, 60))
            env.log.info("cycle %d: %d TLPs sent, %d delivered, %d double starts",
                         env.cycle, i + 1, env.stats["tlps"], env.stats["double_starts"])


@cocotb.test()
async def back_to_back_random(dut):
    """Random mix at two starts per beat, with gaps, lost credits returns and errors."""
    cfg = m.standard_cfg(UP, UP)
    env = await new_env(dut, cfg, seed=5)
    rng = random.Random(11 + cocotb.RANDOM_SEED)

    # Dense traffic, no gaps, fast returns
    env.gap_prob, env.seg1_idle_prob, env.return_prob = 0.0, 0.0, 0.8
    await random_run(env, rng, 300, 0.05)
    await env.drain()

    # Gaps, idle segments and slow returns, so credits run out
    env.gap_prob, env.seg1_idle_prob, env.return_prob = 0.3, 0.3, 0.05
    await random_run(env, rng, 300, 0.05)
    await env.drain()
    env.check_totals()
    assert env.stats["double_starts"] > 50, "too few beats with two starts"
    env.log.info("random traffic: %d TLPs, %d cells, %d errors, %d beats with two starts",
                 env.stats["tlps"], env.stats["cells"], env.stats["errors"],
                 env.stats["double_starts"])


@cocotb.test()
async def receiver_overflow(dut):
    """TLPs beyond the advertised credits are dropped and their credits returned."""
    cfg = m.standard_cfg(UP, UP)
    env = await new_env(dut, cfg, seed=6)
    for v in range(2):
        for c in range(3):
            assert m.budget_holds(v, c), f"credits of VC {v} class {c} overrun their cells"
    assert sum(map(sum, m.CELL_BUDGET)) + m.OVERFLOW_RESERVE <= m.RX_CELLS

    # Posted data of VC 0 and non-posted headers of VC 1 run out
    writes = m.DATA_LIMIT[0][m.CLS_P] // 16
    reads = m.HDR_LIMIT[1][m.CLS_NP]
    env.hold_returns = True
    for i in range(writes + 4):
        env.send(f"256-byte write {i}", m.mem_wr(window(1), 64), ignore_credits=True)
    for i in range(reads + 22):
        env.send(f"read {i}", m.mem_rd(window(2), 1, tc=6), ignore_credits=True)
    await env.run(200)
    env.log.info("cycle %d: %d TLPs overflowed their credits", env.cycle, env.stats["overflows"])
    env.hold_returns = False
    await env.drain()
    env.check_totals()
    assert env.stats["overflows"] == 26, f"saw {env.stats['overflows']} overflows, expected 26"

    # Credits are whole again, so a full set fits
    for i in range(writes):
        env.send(f"write after recovery {i}", m.mem_wr(window(1), 64), ignore_credits=True)
    await env.drain()
    assert env.stats["overflows"] == 26, "overflow after the credits were returned"
    env.log.info("overflow: %d TLPs, %d errors", env.stats["tlps"], env.stats["errors"])


@cocotb.test()
async def link_fall_and_rise(dut):
    """Credits restart at the fall, the hold lasts until the minimum is free, values stay frozen."""
    cfg = m.standard_cfg(DOWN, UP)
    env = await new_env(dut, cfg, seed=7)

    # Fill the posted and non-posted credits and keep them
    env.hold_returns = True
    for i in range(m.DATA_LIMIT[0][m.CLS_P] // 16):
        env.send(f"256-byte write {i}", m.mem_wr(0x4000_0000, 64))
    for i in range(m.HDR_LIMIT[0][m.CLS_NP]):
        env.send(f"read {i}", m.mem_rd(0x4000_0000, 1))
    await env.run(150)
    assert not env.queue, "credits should admit every TLP"

    # Link down with every credit held
    env.link = False
    await env.run(40)
    assert env.hold_seen and env.hold, "o_fc_hold must stay high while no credit is free"
    env.log.info("cycle %d: hold high with the buffer full", env.cycle)

    # Returns arrive one by one until the minimum is free
    env.hold_returns = False
    env.return_prob = 0.02
    while env.hold:
        await env.step()
    frozen = [row[:] for row in env.adv]
    env.log.info("cycle %d: hold released, advertisement %s", env.cycle, frozen)
    env.return_prob = 0.3
    await env.run(100)
    assert env.adv == frozen, "advertisement changed while the link is down"

    # Link up, TLP in the first cycle
    env.link = True
    env.send("write in the first cycle after link up", m.mem_wr(0x4000_0000, 8))
    await env.run(1)
    await env.drain()

    # Posted data returned one credit at a time, so the hold ends exactly at the minimum
    await hold_minimum(env, 256)
    cfg128 = m.standard_cfg(DOWN, UP)
    cfg128.bridges[DOWN].mps = 0
    await change_cfg(env, cfg128)
    await hold_minimum(env, 128)

    # Flap again with TLPs in flight, then more traffic
    rng = random.Random(17 + cocotb.RANDOM_SEED)
    await random_run_down(env, rng, 100)
    await env.run(10)
    env.link = False
    await env.run(60)
    env.link = True
    await random_run_down(env, rng, 100)
    await env.drain()
    env.check_totals()
    env.log.info("link fall and rise: %d TLPs", env.stats["tlps"])


async def hold_minimum(env, mps_bytes):
    """Fill the posted data credits, drop the link and return them one by one."""
    minimum = mps_bytes // 16
    env.hold_returns = True
    # One-credit writes first, as many as one full write takes, so that the header
    # credits last until the data credits are used up
    for i in range(minimum):
        env.send(f"4-byte write {i}", m.mem_wr(0x4000_0000, 1))
    for i in range((m.DATA_LIMIT[0][m.CLS_P] - minimum) // minimum):
        env.send(f"{mps_bytes}-byte write {i}", m.mem_wr(0x4000_0000, mps_bytes // 4))
    await env.run(100)
    assert not env.queue and env.free(0, m.CLS_P, 1) == 0
    env.link = False
    await env.run(10)
    env.hold_returns = False
    env.return_in_order = True
    env.return_prob = 0.5
    held_below = False
    while env.hold:
        held_below |= minimum // 2 <= env.free(0, m.CLS_P, 1) < minimum
        await env.step()
    env.log.info("cycle %d: max payload %d bytes, hold released with %d posted data credits free",
                 env.cycle, mps_bytes, env.free(0, m.CLS_P, 1))
    assert held_below, f"the hold must last while fewer than {minimum} data credits are free"
    assert minimum <= env.free(0, m.CLS_P, 1) <= minimum + 16
    await env.run(20)
    env.return_in_order = False
    env.link = True
    await env.drain()


async def random_run_down(env, rng, count):
    for i in range(count):
        size = rng.choice([1, 4, 16, 64])
        if rng.random() < 0.5:
            env.send(f"mwr{size}", m.mem_wr(0x4000_0000, size, tc=rng.randrange(8)))
        else:
            env.send("cpl", m.cpl(0x0000, size, tc=rng.randrange(8)))
        if i % 20 == 19:
            await env.run(5)


@cocotb.test()
async def reset_mid_traffic(dut):
    """Core reset under traffic, then a TLP in the first cycle after it."""
    cfg = m.standard_cfg(UP, UP)
    env = await new_env(dut, cfg, seed=8)
    rng = random.Random(23 + cocotb.RANDOM_SEED)
    env.return_prob = 0.3
    for round_ in range(3):
        await random_run(env, rng, 120, 0.05)
        await env.run(rng.randrange(5, 30))
        await env.reset(rng.randrange(1, 5))
        env.log.info("cycle %d: reset %d done, %d TLPs waiting", env.cycle, round_, len(env.queue))
    await env.drain()
    env.check_totals()
    env.log.info("resets: %d TLPs after the last reset", env.stats["tlps"])


@cocotb.test()
async def link_down_deasserts(dut):
    """A Deassert_INTx per pin follows the last TLP of a downstream port whose link falls."""
    cfg = m.standard_cfg(DOWN, UP)
    env = await new_env(dut, cfg, seed=31)
    rid = cfg.bridges[DOWN].bid

    # Assert INTA, keep it in the buffer behind writes, then cut a TLP with the link
    env.hold_returns = True
    env.gap_prob = 0.5
    env.send("write before the assert", m.mem_wr(0x4000_0000, 16))
    env.send("assert INTA", m.msg(m.MR_LOCAL, m.CODE_ASSERT_INTA, rid=rid))
    env.send("long write cut by the link", m.mem_wr(0x4000_0000, 64))
    while env.cur is None or env.cur.sent < 2:
        await env.step()
    env.link = False
    await env.run(30)
    names = [f.name for f in env.frames]
    assert not names, f"descriptors still missing after the fall: {names}"
    order = [f.name for f in env.deasserts]
    assert order == ["deassert INTA", "deassert INTB", "deassert INTC", "deassert INTD"], order
    for f in env.deasserts:
        assert f.desc_cycle > 0 and f.expect.action == m.ACT_FWD and f.expect.egress == UP, \
            f"{f.name}: descriptor at cycle {f.desc_cycle}, action {m.ACT_NAMES[f.expect.action]}"
    env.log.info("four Deassert_INTx forwarded to port %d behind the cut write", UP)
    env.gap_prob = 0.0
    env.hold_returns = False
    while env.hold:
        await env.step()
    env.link = True
    await env.drain()

    # Every posted header credit in use at the fall: the messages still go, and the hold
    # lasts until their credits come back as well
    env.deasserts = []
    env.hold_returns = True
    for i in range(m.HDR_LIMIT[0][m.CLS_P]):
        env.send(f"one-dword write {i}", m.mem_wr(0x4000_0000, 1))
    await env.run(120)
    assert not env.queue and env.free(0, m.CLS_P, 0) == 0, "posted headers should be used up"
    env.link = False
    await env.run(20)
    assert env.hold and env.free(0, m.CLS_P, 0) == -4, \
        f"hold {env.hold}, posted headers free {env.free(0, m.CLS_P, 0)}"
    assert all(f.expect.action == m.ACT_FWD and f.desc_cycle > 0 for f in env.deasserts)
    env.hold_returns = False
    env.return_in_order = True
    while env.hold:
        await env.step()
    assert env.free(0, m.CLS_P, 0) >= 1
    env.return_in_order = False
    env.link = True
    env.send("write in the first cycle after the link returns", m.mem_wr(0x4000_0000, 4))
    await env.drain()
    env.log.info("Deassert_INTx sent with no posted header credit free")

    # Upstream link down: dropped without an error, credits returned by the unit
    env.deasserts = []
    cfg2 = m.standard_cfg(DOWN, UP)
    cfg2.ports_up &= ~(1 << UP)
    await change_cfg(env, cfg2)
    env.link = False
    await env.run(30)
    assert [f.expect.action for f in env.deasserts] == [m.ACT_DROP] * 4
    assert all(f.expect.err == m.ERR_NONE and f.desc_cycle > 0 for f in env.deasserts)
    while env.hold:
        await env.step()
    env.link = True
    await change_cfg(env, m.standard_cfg(DOWN, UP))

    # The link falls during a core reset: nothing is made after it
    env.deasserts = []
    env.send("write before the reset", m.mem_wr(0x4000_0000, 16))
    await env.run(3)
    env.link = False
    await env.reset(3)
    await env.run(30)
    assert env.deasserts == [], "Deassert_INTx made for a fall inside the core reset"
    env.link = True
    env.send("write after the reset", m.mem_wr(0x4000_0000, 4))
    await env.drain()
    env.check_totals()
    env.log.info("link down Deassert_INTx: %d TLPs checked", env.stats["tlps"])


@cocotb.test()
async def upstream_link_down(dut):
    """The upstream port makes no Deassert_INTx when its own link falls."""
    cfg = m.standard_cfg(UP, UP)
    env = await new_env(dut, cfg, seed=37)
    env.send("completion", m.cpl(0x1100, 16))
    await env.run(6)
    env.link = False
    await env.run(30)
    assert env.deasserts == []
    while env.hold:
        await env.step()
    env.link = True
    await env.drain()
    env.check_totals()
    env.log.info("upstream link fall: no Deassert_INTx")


@cocotb.test()
async def link_change_in_broadcasts(dut):
    """Links fall and rise while broadcasts arrive back to back, and routing follows within a cycle."""
    cfg = m.standard_cfg(UP, UP)
    env = await new_env(dut, cfg, seed=41)
    for i in range(600):
        env.send(f"broadcast {i}", m.msg(m.MR_BCAST, m.CODE_PME_TURN_OFF))
    await env.run(20)
    masks = set()
    for port in (5, 9, 5, 2, 9, 2):
        # Change the link states right after a sample, so the unit copies them at the next
        # edge, and every broadcast whose last cell the model sees from then on takes them
        state = env.cfg.ports_up ^ (1 << port)
        await Timer(1, unit="ps")
        dut.i_ports_up.value = state
        env.cfg.ports_up = state
        await env.step()
        env.log.info("cycle %d: link of port %d %s", env.cycle, port,
                     "up" if state >> port & 1 else "down")
        await env.run(17)
        masks.add(state)
    assert env.queue, "the broadcasts ran out before the last link change"
    await env.drain()
    env.check_totals()
    env.log.info("link changes under broadcasts: %d TLPs checked, %d link states", env.stats["tlps"],
                 len(masks))


@cocotb.test()
async def pme_turn_off_report(dut):
    """Each forwarded PME_Turn_Off is reported with its descriptor and the mask of its copies."""
    cfg = m.standard_cfg(UP, UP)
    cfg.ports_up = (1 << UP) | (1 << 1) | (1 << 3) | (1 << 6) | (1 << 12)
    env = await new_env(dut, cfg, seed=43)
    B, D, N, MAL = m.ACT_BCAST, m.ACT_DROP, m.ERR_NONE, m.ERR_MALFORMED
    turn_off = m.msg(m.MR_BCAST, m.CODE_PME_TURN_OFF)
    await run_table(env, [
        ("pme turn-off", turn_off, B, N),
        ("other broadcast", m.msg(m.MR_BCAST, 0x40), B, N),
        ("pme turn-off, first of a pair", turn_off, B, N),
        ("pme turn-off, second of a pair", turn_off, B, N),
        ("pme turn-off with a stray dword", turn_off + [7], D, MAL),
    ])
    env.log.info("four links up: %d PME_Turn_Off reports for %d broadcasts",
                 env.stats["turn_offs"], env.stats["turn_off_tlps"])
    assert env.stats["turn_off_tlps"] == 3 and env.stats["turn_offs"] >= 2

    # Other link states, and none down below
    cfg2 = m.standard_cfg(UP, UP)
    cfg2.ports_up = (1 << UP) | (1 << 15) | (1 << 2)
    await change_cfg(env, cfg2)
    await run_table(env, [("pme turn-off to ports 2 and 15", turn_off, B, N)])
    cfg3 = m.standard_cfg(UP, UP)
    cfg3.ports_up = 1 << UP
    await change_cfg(env, cfg3)
    await run_table(env, [("pme turn-off with every downstream link down", turn_off, D, N)])
    env.log.info("PME_Turn_Off reports: %d for %d broadcasts", env.stats["turn_offs"],
                 env.stats["turn_off_tlps"])
    assert env.stats["turn_off_tlps"] == 4

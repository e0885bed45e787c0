"""Transmit unit tests against the TLP model."""
import random

import cocotb
from cocotb.clock import Clock

from tx_model import CPL, NP, P, Harness, build, build_intx, build_local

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

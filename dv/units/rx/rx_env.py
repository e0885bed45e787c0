"""Test environment of the receive unit: link partner, buffer model and checkers."""
import random
from collections import deque
from dataclasses import dataclass

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import rx_model as m

CELL_W = 259
DESC_W = 69
PROF_W = 18
ERR_W = 132
RET_W = 10
MAX_DESC_DELAY = 2


def resolved(handle):
    """Value of a signal with unknown bits read as 0 (data fields beside a low valid)."""
    text = str(handle.value).lower().replace("x", "0").replace("z", "0")
    return int(text, 2) if text else 0


def bits(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def unpack_desc(v):
    fields = {}
    pos = DESC_W
    for name, width in (("valid", 1), ("action", 3), ("egress", 4), ("dest_mask", 16),
                        ("vc", 1), ("cls", 2), ("ro", 1), ("ido", 1), ("rid", 16),
                        ("bucket", 8), ("ncells", 4), ("dwords", 7), ("data_credits", 5)):
        pos -= width
        fields[name] = bits(v, pos, width)
    return fields


@dataclass
class Frame:
    """One TLP as the link partner sends it."""
    name: str
    words: list
    has_end: bool = True
    ignore_credits: bool = False
    generated: bool = False
    sent: int = 0
    truncated: bool = False
    overflow: bool = False
    extra: int = 0
    expect: object = None
    start_cycle: int = -1
    first_cell_cycle: int = -1
    desc_cycle: int = -1

    @property
    def segments(self):
        return -(-len(self.words) // 16)


class RxEnv:
    def __init__(self, dut, cfg, seed=1):
        self.dut = dut
        self.log = dut._log
        self.cfg = cfg
        self.rng = random.Random(seed)
        self.cycle = 0
        self.link = True
        self.gap_prob = 0.0
        self.seg1_idle_prob = 0.0
        self.return_prob = 0.5
        self.hold_returns = False
        self.return_in_order = False
        self.check_credits = True
        self.queue = deque()
        self.stats = {"double_starts": 0, "tlps": 0, "cells": 0, "errors": 0, "overflows": 0,
                      "lost_end_seg0": 0, "lost_end_seg1": 0, "turn_offs": 0}
        self.hold_seen = False
        self.cfg_pending = False
        self.reset_model()

    # Model state that a core reset clears
    def reset_model(self):
        self.cur = None
        self.dangling = None
        self.frames = deque()
        self.cell_frames = deque()
        self.open_stream = None
        self.last_cell_cycle = {}
        self.pending_returns = []
        self.alloc = [[[m.HDR_LIMIT[v][c], m.DATA_LIMIT[v][c]] for c in range(3)] for v in range(2)]
        self.recv = [[[0, 0] for _ in range(3)] for _ in range(2)]
        self.adv = [[list(x) for x in row] for row in self.alloc]
        self.hold = False
        self.inject_busy = 0
        self.deasserts = []
        self.link_prev = False
        self.consumed = [[[0, 0] for _ in range(3)] for _ in range(2)]
        self.s0_starts = []
        self.drive_starts = []
        self.drops_now = []
        self.ret_now = None
        self.stat_sum = [0, 0, 0]
        self.desc_count = [0, 0, 0]

    async def start(self):
        Clock(self.dut.i_clk, 2500, unit="ps").start()
        self.dut.i_rst_n.value = 0
        self.idle_inputs()
        self.apply_cfg()
        for _ in range(3):
            await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.link_prev = False

    def idle_inputs(self):
        d = self.dut
        d.i_rx_valid.value = 0
        d.i_rx_sop.value = 0
        d.i_rx_eop.value = 0
        d.i_rx_eop_dw.value = 0
        d.i_rx_data.value = 0
        d.i_credit_ret.value = 0
        d.i_link_up.value = int(self.link)

    def apply_cfg(self):
        d = self.dut
        d.i_port_id.value = self.cfg.port
        d.i_bridge.value = self.cfg.pack_bridges()
        d.i_cfg.value = self.cfg.pack_cfg()
        d.i_ports_up.value = self.cfg.ports_up

    def send(self, name, words, **kw):
        self.queue.append(Frame(name, list(words), **kw))

    # Core reset in mid-traffic, then a beat in the first cycle after it
    async def reset(self, cycles=3):
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        self.log.info("cycle %d: core reset for %d cycles", self.cycle, cycles)
        self.dut.i_rst_n.value = 0
        self.idle_inputs()
        lost = [f for f in self.frames if f is not self.cur]
        if self.cur is not None:
            self.queue.appendleft(Frame(self.cur.name, self.cur.words, self.cur.has_end,
                                        self.cur.ignore_credits))
        self.log.info("cycle %d: %d TLPs in flight are lost with the reset", self.cycle, len(lost))
        for _ in range(cycles - 1):
            await FallingEdge(self.dut.i_clk)
            self.cycle += 1
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        self.reset_model()
        self.dut.i_rst_n.value = 1
        self.drive()
        await ReadOnly()
        self.sample()
        self.credit_step()

    # Credits
    def free(self, v, c, k):
        mod = m.HDR_MOD if k == 0 else m.DATA_MOD
        x = (self.alloc[v][c][k] - self.recv[v][c][k]) % mod
        return x - mod if x >= mod // 2 else x

    def partner_allows(self, dec):
        v, c = (self.cfg.tc_vc >> dec.tc) & 1, dec.cls
        for k, need, mod in ((0, 1, m.HDR_MOD), (1, dec.data_credits, m.DATA_MOD)):
            limit = self.adv[v][c][k]
            if (limit - (self.consumed[v][c][k] + need)) % mod > mod // 2:
                return False
        return True

    def partner_consume(self, dec):
        v, c = (self.cfg.tc_vc >> dec.tc) & 1, dec.cls
        self.consumed[v][c][0] = (self.consumed[v][c][0] + 1) % m.HDR_MOD
        self.consumed[v][c][1] = (self.consumed[v][c][1] + dec.data_credits) % m.DATA_MOD

    # Link partner: build one beat
    def build_beat(self):
        data, sop, eop, eop_dw, starts = 0, 0, 0, 0, []
        if not self.link or self.rng.random() < self.gap_prob:
            return None
        any_seg = False
        idle_after_unended = 0
        for s in range(2):
            if self.cur is None:
                start = bool(self.queue) and not (s == 1 and self.rng.random() < self.seg1_idle_prob)
                if start:
                    dec = m.decode(self.queue[0].words, self.cfg)
                    start = self.queue[0].ignore_credits or self.partner_allows(dec)
                if not start:
                    # An idle segment after a TLP without end is taken as more of it
                    if self.dangling is not None:
                        idle_after_unended += 1
                    continue
                if self.dangling is not None:
                    self.dangling.extra += idle_after_unended
                    idle_after_unended = 0
                    self.dangling = None
                if self.frames and not self.frames[-1].has_end and \
                        self.frames[-1].sent == self.frames[-1].segments:
                    self.stats[f"lost_end_seg{s}"] += 1
                self.cur = self.queue.popleft()
                self.cur.start_cycle = self.cycle
                self.partner_consume(dec)
                self.frames.append(self.cur)
                self.cell_frames.append(self.cur)
                sop |= 1 << s
                starts.append((s, dec, self.cur))
            f = self.cur
            seg = f.words[16 * f.sent:16 * f.sent + 16]
            for j, w in enumerate(seg):
                data |= (w & 0xFFFFFFFF) << (512 * s + 32 * j)
            f.sent += 1
            any_seg = True
            if f.sent == f.segments:
                if f.has_end:
                    eop |= 1 << s
                    eop_dw |= (len(seg) - 1) << (4 * s)
                else:
                    self.dangling = f
                self.cur = None
        if not any_seg:
            return None
        if self.dangling is not None:
            self.dangling.extra += idle_after_unended
        if len(starts) == 2:
            self.stats["double_starts"] += 1
        return data, sop, eop, eop_dw, starts

    def truncate_open(self):
        self.dangling = None
        if self.cur is not None:
            self.cur.truncated = True
            self.log.info("cycle %d: %s cut by the link going down after %d segments",
                          self.cycle, self.cur.name, self.cur.sent)
            self.cur = None

    def injects(self):
        return self.cfg.port != self.cfg.upstream

    def expect_deasserts(self):
        """A downstream port's link fell: a Deassert_INTx per pin follows its last TLP."""
        if not self.injects():
            return
        rid = self.cfg.bridges[self.cfg.port].bid
        for pin in range(4):
            f = Frame(f"deassert INT{'ABCD'[pin]}", m.deassert_intx(rid, pin), generated=True)
            f.expect = m.expect_generated(f.name, f.words, self.cfg)
            f.sent = 1
            self.frames.append(f)
            self.cell_frames.append(f)
            self.deasserts.append(f)
        self.log.info("cycle %d: link down, four Deassert_INTx expected, %s", self.cycle,
                      m.ACT_NAMES[self.deasserts[-1].expect.action])

    # Buffer model: return credits of queued TLPs
    def build_returns(self):
        ret = [[[0, 0] for _ in range(3)] for _ in range(2)]
        if self.hold_returns or not self.pending_returns:
            return ret
        if self.return_in_order:
            if self.rng.random() < self.return_prob:
                v, c, dc = self.pending_returns.pop(0)
                ret[v][c] = [1, dc]
            return ret
        keep = []
        for (v, c, dc) in self.pending_returns:
            if (self.rng.random() < self.return_prob and ret[v][c][0] < 7
                    and ret[v][c][1] + dc <= 127):
                ret[v][c][0] += 1
                ret[v][c][1] += dc
            else:
                keep.append((v, c, dc))
        self.pending_returns = keep
        return ret

    def drive(self):
        d = self.dut
        if self.cfg_pending:
            self.apply_cfg()
            self.cfg_pending = False
        d.i_link_up.value = int(self.link)
        beat = self.build_beat()
        if beat is None:
            d.i_rx_valid.value = 0
            d.i_rx_sop.value = 0
            d.i_rx_eop.value = 0
            self.drive_starts = []
        else:
            data, sop, eop, eop_dw, starts = beat
            d.i_rx_valid.value = 1
            d.i_rx_data.value = data
            d.i_rx_sop.value = sop
            d.i_rx_eop.value = eop
            d.i_rx_eop_dw.value = eop_dw
            self.drive_starts = starts
        self.ret_now = self.build_returns()
        v = 0
        for vc in range(2):
            for c in range(3):
                h, dd = self.ret_now[vc][c]
                v |= (h << 7 | dd) << ((vc * 3 + c) * RET_W)
        d.i_credit_ret.value = v

    # Checkers
    def expect_of(self, f):
        if f.expect is None:
            words = f.words
            if f.extra:
                words = words + [0] * (16 * f.segments - len(words) + 16 * f.extra)
            f.expect = m.expect_tlp(f.name, words, self.cfg, f.overflow,
                                    f.has_end and not f.truncated,
                                    f.sent if f.truncated else None)
        return f.expect

    def sample(self):
        d = self.dut
        cyc = self.cycle
        cells = resolved(d.o_cell)
        ends = sum(bits(cells, lane * CELL_W + 256, 1) & bits(cells, lane * CELL_W + 258, 1)
                   for lane in range(4))
        assert ends <= 2, f"cycle {cyc}: {ends} last cells in one cycle"
        for lane in range(4):
            c = bits(cells, lane * CELL_W, CELL_W)
            valid, first, last = c >> 258 & 1, c >> 257 & 1, c >> 256 & 1
            data = c & ((1 << 256) - 1)
            if not valid:
                for later in range(lane + 1, 4):
                    assert not bits(cells, later * CELL_W + 258, 1), "cell lanes not packed"
                break
            self.stats["cells"] += 1
            if first:
                assert self.open_stream is None, f"cycle {cyc}: first cell inside an open TLP"
                assert self.cell_frames, f"cycle {cyc}: cells of an unexpected TLP"
                self.open_stream = (self.cell_frames.popleft(), [])
                self.open_stream[0].first_cell_cycle = cyc
            assert self.open_stream is not None, f"cycle {cyc}: cell outside a TLP"
            self.open_stream[1].append(data)
            if last:
                f, got = self.open_stream
                exp = self.expect_of(f)
                assert len(got) == len(exp.cells), \
                    f"cycle {cyc}: {f.name} wrote {len(got)} cells, expected {len(exp.cells)}"
                if exp.check_data:
                    for i, (g, e) in enumerate(zip(got, exp.cells)):
                        assert g == e, f"cycle {cyc}: {f.name} cell {i} data {g:x} expected {e:x}"
                self.last_cell_cycle[id(f)] = cyc
                self.open_stream = None

        descs = resolved(d.o_desc)
        errs = resolved(d.o_err)
        profs = resolved(d.o_prof)
        self.drops_now = []
        turn_off_mask = None
        for lane in range(2):
            ds = unpack_desc(bits(descs, lane * DESC_W, DESC_W))
            er = bits(errs, lane * ERR_W, ERR_W)
            pr = bits(profs, lane * PROF_W, PROF_W)
            if not ds["valid"]:
                assert not er >> 131, f"cycle {cyc}: error without descriptor"
                assert not pr >> 17, f"cycle {cyc}: profile sample without descriptor"
                continue
            assert self.frames, f"cycle {cyc}: descriptor of an unexpected TLP"
            f = self.frames.popleft()
            f.desc_cycle = cyc
            self.last_desc = f
            exp = self.expect_of(f)
            last = self.last_cell_cycle.pop(id(f), None)
            assert last is not None, f"cycle {cyc}: {f.name} descriptor before its last cell"
            self.stats["max_desc_delay"] = max(self.stats.get("max_desc_delay", 0), cyc - last)
            assert last <= cyc <= last + MAX_DESC_DELAY, \
                f"cycle {cyc}: {f.name} descriptor {cyc - last} cycles after its last cell"
            want = {"action": exp.action, "egress": exp.egress, "dest_mask": exp.mask,
                    "vc": exp.vc, "cls": exp.cls, "ro": int(exp.ro), "ido": int(exp.ido),
                    "rid": exp.rid, "bucket": exp.bucket, "ncells": len(exp.cells),
                    "dwords": exp.dwords, "data_credits": exp.data_credits % 32}
            for k, v in want.items():
                assert ds[k] == v, \
                    f"cycle {cyc}: {f.name} descriptor {k} = {ds[k]}, expected {v} ({ds})"
            err_valid, kind, hdr = er >> 131, bits(er, 128, 3), er & ((1 << 128) - 1)
            assert err_valid == int(exp.err != m.ERR_NONE), \
                f"cycle {cyc}: {f.name} error valid {err_valid}, expected kind {exp.err}"
            if err_valid:
                self.stats["errors"] += 1
                self.stats["overflows"] += int(kind == m.ERR_OVERFLOW)
                assert kind == exp.err, f"cycle {cyc}: {f.name} error {kind}, expected {exp.err}"
                assert hdr == exp.hdr, f"cycle {cyc}: {f.name} error header {hdr:x}"
            prof_valid = pr >> 17
            assert prof_valid == int(exp.action == m.ACT_FWD), f"cycle {cyc}: {f.name} profile"
            if prof_valid:
                assert bits(pr, 9, 8) == exp.bucket and bits(pr, 0, 9) == 4 * exp.dwords, \
                    f"cycle {cyc}: {f.name} profile sample {pr:x}"
            self.stats["tlps"] += 1
            if not f.generated:
                self.desc_count[0] += 1
                self.desc_count[1] += exp.dwords
                self.desc_count[2] += int(exp.action == m.ACT_DROP)
            if exp.action == m.ACT_BCAST and (f.words[1] & 0xFF) == m.CODE_PME_TURN_OFF:
                turn_off_mask = (turn_off_mask or 0) | exp.mask
                self.stats["turn_off_tlps"] = self.stats.get("turn_off_tlps", 0) + 1
            if exp.action == m.ACT_DROP:
                self.drops_now.append((exp.vc, exp.cls, exp.data_credits))
            else:
                self.pending_returns.append((exp.vc, exp.cls, exp.data_credits))
            if self.log_each:
                self.log.info("cycle %d: %s %s err %d cells %d", cyc, f.name,
                              m.ACT_NAMES[exp.action], exp.err, len(exp.cells))
        # A forwarded PME_Turn_Off is reported with its descriptor, with the mask of its copies
        pulse = int(d.o_pme_turn_off.value)
        assert pulse == int(turn_off_mask is not None), \
            f"cycle {cyc}: PME_Turn_Off report {pulse}, model mask {turn_off_mask}"
        if pulse:
            got = resolved(d.o_pme_turn_off_mask)
            assert got == turn_off_mask, \
                f"cycle {cyc}: PME_Turn_Off mask {got:#06x}, expected {turn_off_mask:#06x}"
            self.stats["turn_offs"] += 1
        st = resolved(d.o_stat)
        self.stat_sum[0] += st >> 10
        self.stat_sum[1] += bits(st, 2, 8)
        self.stat_sum[2] += st & 3

    log_each = False

    def credit_step(self):
        """Check the credit outputs and advance the credit model by one cycle."""
        d = self.dut
        fc = resolved(d.o_fc)
        hold = int(d.o_fc_hold.value)
        if self.check_credits:
            assert hold == int(self.hold), f"cycle {self.cycle}: o_fc_hold {hold}, model {self.hold}"
            for v in range(2):
                for c in range(3):
                    for k in range(2):
                        got = bits(fc, (v * 6 + 2 * c + k) * 12, 12)
                        assert got == self.adv[v][c][k], \
                            f"cycle {self.cycle}: credit vc{v} cls{c} {'hd'[k]} {got}, " \
                            f"model {self.adv[v][c][k]}"
        if hold:
            self.hold_seen = True

        # Overflow of the starts decoded this cycle
        taken = {}
        for s, dec, f in self.s0_starts:
            v = (self.cfg.tc_vc >> dec.tc) & 1
            c = dec.cls
            th, td = taken.get((v, c), (0, 0))
            f.overflow = (self.free(v, c, 0) - th < 1) or (self.free(v, c, 1) - td < dec.data_credits)
            taken[(v, c)] = (th + 1, td + dec.data_credits)

        fall = self.link_prev and not self.link
        inject_vc = self.cfg.tc_vc & 1
        busy = self.inject_busy > 0
        if busy:
            self.inject_busy -= 1
        mins_met = True
        for v in range(2):
            for c in range(3):
                min_d = 1 if c == m.CLS_NP else self.cfg.mps_bytes // 16
                if self.free(v, c, 0) < 1 or self.free(v, c, 1) < min_d:
                    mins_met = False
        for v in range(2):
            for c in range(3):
                ret = list(self.ret_now[v][c]) if self.ret_now else [0, 0]
                for (dv, dc, dd) in self.drops_now:
                    if (dv, dc) == (v, c):
                        ret[0] += 1
                        ret[1] += dd
                chg = taken.get((v, c), (0, 0))
                if fall and self.injects() and (v, c) == (inject_vc, m.CLS_P):
                    chg = (chg[0] + 4, chg[1])
                for k, mod in ((0, m.HDR_MOD), (1, m.DATA_MOD)):
                    if fall:
                        self.alloc[v][c][k] = (self.alloc[v][c][k] + ret[k] - self.recv[v][c][k]
                                               - chg[k]) % mod
                        self.recv[v][c][k] = 0
                    else:
                        self.alloc[v][c][k] = (self.alloc[v][c][k] + ret[k]) % mod
                        self.recv[v][c][k] = (self.recv[v][c][k] + chg[k]) % mod
                    if self.hold or self.link or fall:
                        self.adv[v][c][k] = self.alloc[v][c][k]
        self.hold = fall or (self.hold and (not mins_met or busy))
        if fall and self.injects():
            self.inject_busy = 3
        self.link_prev = self.link
        self.s0_starts = list(self.drive_starts) if self.link else []

    async def step(self):
        """One clock cycle: drive, then check what the unit shows in it."""
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        if not self.link and self.link_prev:
            self.truncate_open()
            self.expect_deasserts()
        if not self.link:
            self.consumed = [[[0, 0] for _ in range(3)] for _ in range(2)]
        self.drive()
        await ReadOnly()
        self.sample()
        self.credit_step()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def busy(self):
        return bool(self.queue or self.cur or self.frames or self.pending_returns)

    async def drain(self, limit=20000):
        start = self.cycle
        while self.busy():
            assert self.cycle - start < limit, \
                f"cycle {self.cycle}: watchdog, {len(self.queue)} queued, {len(self.frames)} " \
                f"without descriptor, {len(self.pending_returns)} credit returns pending"
            await self.step()
        await self.run(12)
        assert not self.frames and self.open_stream is None

    def check_totals(self):
        self.log.info("longest wait from last cell to descriptor: %d cycles",
                      self.stats.get("max_desc_delay", 0))
        assert self.stat_sum == self.desc_count, \
            f"statistics {self.stat_sum}, descriptors {self.desc_count}"

"""TLP builder, reorder-buffer driver and checker for the transmit unit."""
import os
import random
from collections import deque

from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

P, NP, CPL = 0, 1, 2
CLASS_NAME = {P: "P", NP: "NP", CPL: "CPL"}
LANES = 4
NUM_VCS = 2
CELL_DW = 8
SEG_DW = 16
HDR_MOD = 1 << 8
DATA_MOD = 1 << 12
MASK32 = (1 << 32) - 1
INTX_ASSERT = 0x20
INTX_DEASSERT = 0x24
PM_PME = 0x18
PME_TO_ACK = 0x1B
MSG_TO_ROOT = 0b10000
MSG_GATHER = 0b10101


def data_credits(dw0):
    """Data credits of a TLP from its first header dword."""
    fmt = (dw0 >> 29) & 7
    length = dw0 & 0x3FF
    if not fmt & 2:
        return 0
    if length == 0:
        length = 1024
    return (length + 3) // 4


class Tlp:
    """One TLP with its dwords and switch metadata."""

    def __init__(self, uid, vc, cls, src, dwords, ro=False, intx=None):
        self.uid = uid
        self.vc = vc
        self.cls = cls
        self.src = src
        self.ro = ro
        self.dwords = dwords
        self.intx = intx
        self.ncells = (len(dwords) + CELL_DW - 1) // CELL_DW
        self.dcred = data_credits(dwords[0])
        self.local = False
        self.pme_ack = False
        self.release_after = 0

    @property
    def queue(self):
        return self.vc * 3 + self.cls

    def cells(self):
        out = []
        for c in range(self.ncells):
            value = 0
            for j, dw in enumerate(self.dwords[c * CELL_DW:(c + 1) * CELL_DW]):
                value |= dw << (32 * j)
            out.append(value)
        return out

    def __repr__(self):
        return f"TLP {self.uid} vc{self.vc} {CLASS_NAME[self.cls]} src{self.src} {len(self.dwords)}DW"


def build(uid, vc, cls, src, payload_dw=0, ro=False, rng=None):
    """A memory write, memory read or completion with data, tagged by uid in dword 2."""
    rng = rng or random
    attr = (1 << 13) if ro else 0
    if cls == P:
        hdr = [(0b011 << 29) | attr | (payload_dw & 0x3FF), (src << 24) | 0xFF, 0x5A000000 | uid, 0]
    elif cls == NP:
        hdr = [(0b001 << 29) | attr | 16, (src << 24) | 0xFF, 0x5A000000 | uid, 0]
        payload_dw = 0
    else:
        hdr = [(0b010 << 29) | (0b01010 << 24) | attr | (payload_dw & 0x3FF), src << 16,
               0x5A000000 | uid]
    payload = [rng.getrandbits(32) for _ in range(payload_dw)]
    return Tlp(uid, vc, cls, src, hdr + payload, ro=ro)


def build_intx(uid, vc, src, pin, assert_wire):
    """An Assert_INTx or Deassert_INTx message from a downstream port."""
    code = (INTX_ASSERT if assert_wire else INTX_DEASSERT) + pin
    hdr = [(0b001 << 29) | (0b10100 << 24), (src << 24) | code, 0x5A000000 | uid, 0]
    return Tlp(uid, vc, P, src, hdr, intx=(pin, assert_wire))


def build_message(uid, vc, src, routing, code):
    """A message without data from a downstream port, tagged by uid in dword 2."""
    hdr = [(0b001 << 29) | (routing << 24), ((src + 2) << 24) | code, 0x5A000000 | uid, 0]
    tlp = Tlp(uid, vc, P, src, hdr)
    tlp.pme_ack = routing == MSG_GATHER and code == PME_TO_ACK
    return tlp


def pme_to_ack_words(requester):
    """The PME_TO_Ack that the switch sends upstream, from the given requester ID."""
    return [(0b001 << 29) | (MSG_GATHER << 24), (requester << 16) | PME_TO_ACK, 0, 0]


def build_local(uid, cls, src):
    """A one-cell TLP that the switch generates."""
    if cls == P:
        dws = [(0b011 << 29) | (0b10000 << 24) | 1, (src << 24) | 0x7F, 0x5A000000 | uid, 0,
               0x12345678]
    else:
        dws = [(0b010 << 29) | (0b01010 << 24) | 1, src << 16, 0x5A000000 | uid, 0xCAFEF00D]
    tlp = Tlp(uid, 0, cls, src, dws)
    tlp.local = True
    return tlp


def assertion_failures():
    """Count design assertion failures in the simulator log written so far."""
    results = os.environ.get("COCOTB_RESULTS_FILE")
    if not results:
        return 0
    log = os.path.join(os.path.dirname(results), "sim.log")
    if not os.path.exists(log):
        return 0
    with open(log, errors="replace") as handle:
        return sum(1 for line in handle if "ProcAssertFail" in line or "Assertion failed" in line)


def uid_of(dwords):
    return dwords[2] & 0xFFFFFF


class Harness:
    """Drives the harness pins once a cycle and checks every TLP that leaves."""

    def __init__(self, dut, port_id=3, upstream=0, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.port_id = port_id
        self.upstream = upstream
        self.log = dut._log
        self.cycle = 0
        self.tx_ready_prob = 1.0
        self.ur_ready_prob = 1.0
        self.link_up = True
        self.hooks = []
        self.weights = [1, 1]
        self.tc_vc = 0
        self.stall_prob = 0.0
        self.stall_burst = 0.0
        self.stall_left = 0
        self.not_ready_cycles = 0
        self.phantom_uid = 0xF00000
        self.inf = [[False] * 6 for _ in range(NUM_VCS)]
        self.ports_up = 0xFFFF
        self.bridge_id = 0x0100
        self.copy_flight = 0
        self.copy_latency = 6
        self.reset_model()

    def reset_model(self):
        self.pending = [deque() for _ in range(6)]
        self.posted_pushed = [0] * NUM_VCS
        self.posted_started = [0] * NUM_VCS
        self.inflight = None
        self.copy_list = deque()
        self.room_left = None
        self.rr = 0
        self.local_q = {"cfg": deque(), "cong": deque()}
        self.local_cur = {"cfg": None, "cong": None}
        self.limit = [[0] * 6 for _ in range(NUM_VCS)]
        self.consumed = [[0] * 6 for _ in range(NUM_VCS)]
        self.expected = {}
        self.enq_order = []
        self.posted_enqueued = [0] * NUM_VCS
        self.posted_done = [0] * NUM_VCS
        self.barrier = {}
        self.queue_seq = [deque() for _ in range(6)]
        self.sent = []
        self.sent_uids = set()
        self.partial = None
        self.beats = 0
        self.two_start_beats = 0
        self.ur = []
        self.drops = 0
        self.stat_tlps = 0
        self.discardable = set()
        self.wires = {}
        self.prev_link_up = True
        self.local_sent_at = {}
        self.inside = [0] * NUM_VCS
        self.intx_out = []
        self.pme_sent = []
        self.pme_dropped = 0
        self.turn_off_mask = None

    # Settings and credits
    def set_limit(self, vc, kind, value):
        self.limit[vc][kind] = value

    def grant(self, vc, kind, amount):
        """Return credits, never advertising more than the field can express."""
        window = 100 if kind % 2 == 0 else 1800
        self.limit[vc][kind] = min(self.limit[vc][kind] + amount,
                                   max(self.limit[vc][kind], self.consumed[vc][kind] + window))

    def open_credits(self):
        """Keep every credit type topped up from now on."""
        def top_up(hh):
            for vc in range(NUM_VCS):
                for kind in range(6):
                    hh.grant(vc, kind, 4000)
        top_up(self)
        self.hooks.append(top_up)

    async def reset(self, cycles=4):
        dut = self.dut
        await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 0
        self.drive_idle()
        for _ in range(cycles):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.reset_model()
        self.log.info("reset released")

    def drive_idle(self):
        dut = self.dut
        dut.i_port_id.value = self.port_id
        dut.i_upstream_port.value = self.upstream
        dut.i_vc_weight.value = self.weights[0] | (self.weights[1] << 4)
        dut.i_tc_vc.value = self.tc_vc
        for name in ("i_cell_valid", "i_cell_first", "i_cell_last", "i_cell_src", "i_cell_vc",
                     "i_cell_cls", "i_cell_ro", "i_cell_ncells", "i_cell_dwords", "i_cell_data"):
            getattr(dut, name).value = 0
        for name in ("i_cfg_valid", "i_cfg_cls", "i_cfg_dwords", "i_cfg_data", "i_cong_valid",
                     "i_cong_cls", "i_cong_dwords", "i_cong_data"):
            getattr(dut, name).value = 0
        dut.i_tx_ready.value = 0
        dut.i_ur_ready.value = 0
        dut.i_write_stall.value = 0
        dut.i_link_up.value = 1 if self.link_up else 0
        dut.i_ports_up.value = self.ports_up
        dut.i_bridge_id.value = self.bridge_id
        dut.i_pme_turn_off.value = 0
        dut.i_pme_turn_off_mask.value = 0
        self.drive_limits()

    def drive_limits(self):
        dut = self.dut
        names = ["i_ph_limit", "i_pd_limit", "i_nph_limit", "i_npd_limit", "i_cplh_limit",
                 "i_cpld_limit"]
        for kind, name in enumerate(names):
            width = 8 if kind % 2 == 0 else 12
            mod = 1 << width
            value = 0
            for vc in range(NUM_VCS):
                value |= (self.limit[vc][kind] % mod) << (width * vc)
            getattr(dut, name).value = value
        inf = 0
        for kind in range(6):
            for vc in range(NUM_VCS):
                if self.inf[vc][kind]:
                    inf |= 1 << (kind * NUM_VCS + vc)
        dut.i_inf.value = inf

    # Traffic
    def turn_off(self, mask):
        """Report a PME_Turn_Off broadcast to the ports in mask for one cycle, at the next step."""
        self.turn_off_mask = mask

    def push(self, tlp):
        """Queue a TLP in the reorder-buffer model, behind the posted TLPs of its VC."""
        self.expected[tlp.uid] = tlp
        if tlp.cls == P:
            self.posted_pushed[tlp.vc] += 1
        elif not (tlp.cls == CPL and tlp.ro):
            tlp.release_after = self.posted_pushed[tlp.vc]
        self.pending[tlp.queue].append(tlp)

    def push_local(self, which, tlp):
        self.expected[tlp.uid] = tlp
        self.local_q[which].append(tlp)

    def note_enqueued(self, tlp):
        """The TLP's last cell went to the DUT: record its order facts."""
        self.enq_order.append(tlp.uid)
        self.queue_seq[tlp.queue].append(tlp.uid)
        if tlp.cls == P:
            self.posted_enqueued[tlp.vc] += 1
        else:
            self.barrier[tlp.uid] = self.posted_enqueued[tlp.vc]

    def room(self):
        raw = int(self.dut.o_room.value)
        return [(raw >> (10 * q)) & 0x3FF for q in range(6)]

    def release_copies(self):
        """Release up to two TLPs as the reorder buffer does, against the room seen a cycle
        ago less the cells released and not yet handed over, with at most copy_flight TLPs
        waiting for their first cell."""
        room = self.room()
        if self.room_left is None:
            self.room_left = list(room)
        waiting = sum(1 for _, idx, _ in self.copy_list if idx == 0)
        released = 0
        for k in range(6):
            q = (self.rr + k) % 6
            if released == 2 or waiting + released >= self.copy_flight:
                break
            if not self.pending[q] or self.room_left[q] < self.pending[q][0].ncells:
                continue
            head = self.pending[q][0]
            if self.posted_started[head.vc] < head.release_after:
                continue
            self.pending[q].popleft()
            self.room_left[q] -= head.ncells
            if head.cls == P:
                self.posted_started[head.vc] += 1
            self.copy_list.append((head, 0, self.cycle + self.copy_latency))
            released += 1
            self.rr = (q + 1) % 6
        unsent = [0] * 6
        for tlp, idx, _ in self.copy_list:
            unsent[tlp.queue] += tlp.ncells - idx
        self.room_left = [room[q] - unsent[q] for q in range(6)]

    def plan_copies(self):
        """Hand over up to four released cells in release order, two TLP starts at most."""
        lanes = []
        starts = 0
        while self.copy_list and len(lanes) < LANES:
            tlp, idx, due = self.copy_list[0]
            if due > self.cycle or (idx == 0 and starts == 2):
                break
            starts += int(idx == 0)
            lanes.append((tlp, idx, tlp.cells()[idx]))
            if idx + 1 == tlp.ncells:
                self.copy_list.popleft()
            else:
                self.copy_list[0] = (tlp, idx + 1, due)
        return lanes

    def plan_cells(self):
        """Choose up to four cells for this cycle, never past the room."""
        if self.copy_flight:
            return self.plan_copies()
        budget = self.room()
        lanes = []
        starts = 0
        if self.inflight is not None:
            tlp, cells, idx = self.inflight
            budget[tlp.queue] -= len(cells) - idx
        while len(lanes) < LANES:
            if self.inflight is None:
                if starts == 2:
                    break
                chosen = None
                for k in range(6):
                    q = (self.rr + k) % 6
                    if self.pending[q] and budget[q] >= self.pending[q][0].ncells:
                        head = self.pending[q][0]
                        if self.posted_started[head.vc] >= head.release_after:
                            chosen = q
                            break
                if chosen is None:
                    break
                self.rr = (chosen + 1) % 6
                tlp = self.pending[chosen].popleft()
                budget[chosen] -= tlp.ncells
                if tlp.cls == P:
                    self.posted_started[tlp.vc] += 1
                self.inflight = (tlp, tlp.cells(), 0)
                starts += 1
            tlp, cells, idx = self.inflight
            lanes.append((tlp, idx, cells[idx]))
            idx += 1
            if idx == len(cells):
                self.inflight = None
            else:
                self.inflight = (tlp, cells, idx)
        return lanes

    def drive_cells(self, lanes):
        dut = self.dut
        fields = {k: 0 for k in ("valid", "first", "last", "src", "vc", "cls", "ro", "ncells",
                                 "dwords", "data")}
        for lane, (tlp, idx, data) in enumerate(lanes):
            fields["valid"] |= 1 << lane
            fields["first"] |= (idx == 0) << lane
            fields["last"] |= (idx == tlp.ncells - 1) << lane
            fields["src"] |= tlp.src << (4 * lane)
            fields["vc"] |= tlp.vc << lane
            fields["cls"] |= tlp.cls << (2 * lane)
            fields["ro"] |= int(tlp.ro) << lane
            fields["ncells"] |= tlp.ncells << (4 * lane)
            fields["dwords"] |= len(tlp.dwords) << (7 * lane)
            fields["data"] |= data << (256 * lane)
            self.inside[tlp.vc] += 1
            if idx == tlp.ncells - 1:
                self.note_enqueued(tlp)
        for key, value in fields.items():
            getattr(dut, "i_cell_" + key).value = value

    def drive_phantom(self):
        """Offer a one-cell TLP that the port must refuse while its cell ready is low."""
        if self.rng.random() < 0.5:
            self.drive_cells([])
            return
        self.phantom_uid += 1
        tlp = build(self.phantom_uid, self.rng.randrange(NUM_VCS), self.rng.choice((P, NP, CPL)),
                    self.rng.randrange(16), rng=self.rng)
        dut = self.dut
        dut.i_cell_valid.value = 1
        dut.i_cell_first.value = 1
        dut.i_cell_last.value = 1
        dut.i_cell_src.value = tlp.src
        dut.i_cell_vc.value = tlp.vc
        dut.i_cell_cls.value = tlp.cls
        dut.i_cell_ro.value = 0
        dut.i_cell_ncells.value = 1
        dut.i_cell_dwords.value = len(tlp.dwords)
        dut.i_cell_data.value = tlp.cells()[0]

    def drive_stall(self):
        """Hold cell-store writes back on random lanes, and now and then on all of them."""
        mask = 0
        if self.stall_left == 0 and self.rng.random() < self.stall_burst:
            self.stall_left = self.rng.randrange(2, 8)
        if self.stall_left:
            self.stall_left -= 1
            mask = 0xF
        else:
            for lane in range(LANES):
                if self.rng.random() < self.stall_prob:
                    mask |= 1 << lane
        self.dut.i_write_stall.value = mask

    def drive_local(self):
        dut = self.dut
        for which in ("cfg", "cong"):
            if self.local_cur[which] is None and self.local_q[which]:
                self.local_cur[which] = self.local_q[which].popleft()
            tlp = self.local_cur[which]
            getattr(dut, f"i_{which}_valid").value = int(tlp is not None)
            if tlp is not None:
                getattr(dut, f"i_{which}_cls").value = tlp.cls
                getattr(dut, f"i_{which}_dwords").value = len(tlp.dwords)
                getattr(dut, f"i_{which}_data").value = tlp.cells()[0]

    # Checks
    def kind_of(self, tlp):
        return 2 * tlp.cls

    def check_tlp(self, dwords):
        if self.port_id == self.upstream and dwords[0] == pme_to_ack_words(0)[0] and uid_of(dwords) == 0:
            self.take_pme_ack(dwords)
            return
        uid = uid_of(dwords)
        assert uid in self.expected, f"unknown TLP {uid:#x} left the port"
        assert uid not in self.sent_uids, f"TLP {uid} left twice"
        tlp = self.expected[uid]
        want = list(tlp.dwords)
        if tlp.local:
            vc = self.vc_of_tc(dwords[0])
        else:
            vc = tlp.vc
            seq = self.queue_seq[tlp.queue]
            self.retire_intx(tlp.queue, stop=uid)
            assert seq and seq[0] == uid, f"{tlp} left out of order in its queue"
            seq.popleft()
            if tlp.intx is not None and self.port_id == self.upstream:
                code = self.apply_intx(tlp)
                assert code is not None, f"{tlp} left but the collapsed wire did not change"
                want[1] = (want[1] & ~0xFF) | code
                self.intx_out.append(code)
            if tlp.cls == P:
                self.posted_done[vc] += 1
            elif not (tlp.cls == CPL and tlp.ro) and not self.discardable:
                assert self.posted_done[vc] >= self.barrier[uid], \
                    f"{tlp} passed earlier posted TLPs ({self.posted_done[vc]} of {self.barrier[uid]} left)"
        assert dwords == want, f"{tlp} altered"
        if not tlp.local:
            self.inside[vc] -= tlp.ncells
        self.sent_uids.add(uid)
        self.sent.append(tlp)
        if tlp.local:
            self.local_sent_at[uid] = len(self.sent)
        kind = 2 * tlp.cls
        for part, need in ((kind, 1), (kind + 1, tlp.dcred)):
            self.consumed[vc][part] += need
            if not self.inf[vc][part]:
                assert self.consumed[vc][part] <= self.limit[vc][part], \
                    f"{tlp} overran credit type {part} of VC{vc}"

    def retire_intx(self, queue, stop=None):
        """Retire queued TLPs ahead of stop: discarded ones, and INTx messages the collapse drops."""
        seq = self.queue_seq[queue]
        while seq and seq[0] != stop:
            head = self.expected[seq[0]]
            if head.uid in self.discardable:
                seq.popleft()
                continue
            if head.pme_ack and self.port_id == self.upstream:
                seq.popleft()
                self.sent_uids.add(head.uid)
                self.posted_done[head.vc] += 1
                self.pme_dropped += 1
                continue
            if head.intx is None or self.port_id != self.upstream:
                return
            saved = dict(self.wires)
            if self.apply_intx(head) is not None:
                self.wires = saved
                return
            seq.popleft()
            self.sent_uids.add(head.uid)
            self.posted_done[head.vc] += 1

    def take_pme_ack(self, dwords):
        """The switch's own PME_TO_Ack: check its words and charge one posted header credit."""
        for queue in range(6):
            self.retire_intx(queue)
        want = pme_to_ack_words(self.bridge_id)
        assert dwords == want, f"PME_TO_Ack {[hex(d) for d in dwords]} is not {[hex(d) for d in want]}"
        self.pme_sent.append((len(self.sent), self.pme_dropped))
        vc = self.vc_of_tc(dwords[0])
        self.consumed[vc][0] += 1
        if not self.inf[vc][0]:
            assert self.consumed[vc][0] <= self.limit[vc][0], "PME_TO_Ack overran posted header credits"

    def vc_of_tc(self, dw0):
        """The VC that the TC field of a header's first dword maps to."""
        return (self.tc_vc >> ((dw0 >> 20) & 7)) & 1

    def apply_intx(self, tlp):
        """Update the wire of an INTx message; return its code if the collapsed wire changes."""
        pin, level = tlp.intx
        wire = (pin + tlp.src) % 4
        before = self.collapsed(wire)
        self.wires[(tlp.src, pin)] = level
        if self.collapsed(wire) != before:
            return (INTX_ASSERT if level else INTX_DEASSERT) + wire
        return None

    def collapsed(self, wire):
        return any(level for (src, pin), level in self.wires.items() if (pin + src) % 4 == wire)

    def take_beat(self, data, sop, eop, eop_dw):
        self.beats += 1
        if sop == 3:
            self.two_start_beats += 1
        for seg in range(2):
            is_sop = (sop >> seg) & 1
            is_eop = (eop >> seg) & 1
            if self.partial is None:
                if not is_sop:
                    assert seg == 1 and not is_eop, "segment without a TLP start"
                    continue
                self.partial = []
            else:
                assert not is_sop, "TLP started before the previous one ended"
            seg_data = (data >> (512 * seg)) & ((1 << 512) - 1)
            count = ((eop_dw >> (4 * seg)) & 0xF) + 1 if is_eop else SEG_DW
            self.partial.extend((seg_data >> (32 * j)) & MASK32 for j in range(count))
            if is_eop:
                self.check_tlp(self.partial)
                self.partial = None

    async def step(self, drive=True):
        """Run one cycle: drive at the falling edge, then sample what transfers."""
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        if not self.prev_link_up:
            self.partial = None
        self.prev_link_up = self.link_up
        for hook in list(self.hooks):
            hook(self)
        dut.i_link_up.value = 1 if self.link_up else 0
        dut.i_ports_up.value = self.ports_up
        dut.i_bridge_id.value = self.bridge_id
        dut.i_pme_turn_off.value = int(self.turn_off_mask is not None)
        dut.i_pme_turn_off_mask.value = self.turn_off_mask or 0
        self.turn_off_mask = None
        dut.i_vc_weight.value = self.weights[0] | (self.weights[1] << 4)
        dut.i_tc_vc.value = self.tc_vc
        self.drive_limits()
        if self.copy_flight and drive:
            self.release_copies()
        if int(dut.o_cell_ready.value):
            self.drive_cells(self.plan_cells() if drive else [])
        else:
            self.not_ready_cycles += 1
            self.drive_phantom()
        self.drive_stall()
        self.drive_local()
        tx_ready = self.rng.random() < self.tx_ready_prob
        ur_ready = self.rng.random() < self.ur_ready_prob
        dut.i_tx_ready.value = int(tx_ready)
        dut.i_ur_ready.value = int(ur_ready)
        await ReadOnly()
        if not self.link_up:
            assert not int(dut.o_tx_valid.value), f"cycle {self.cycle}: beat offered with the link down"
        if int(dut.o_tx_valid.value) and tx_ready:
            self.take_beat(int(dut.o_tx_data.value), int(dut.o_tx_sop.value),
                           int(dut.o_tx_eop.value), int(dut.o_tx_eop_dw.value))
        if int(dut.o_ur_valid.value) and ur_ready:
            self.ur.append((int(dut.o_ur_src.value), int(dut.o_ur_data.value)))
        for which in ("cfg", "cong"):
            if self.local_cur[which] is not None and int(getattr(dut, f"o_{which}_ready").value):
                tlp = self.local_cur[which]
                if not self.link_up:
                    self.discardable.add(tlp.uid)
                self.local_cur[which] = None
        self.drops += int(dut.o_stat_drops.value)
        self.stat_tlps += int(dut.o_stat_tlps.value)
        if self.link_up:
            self.check_depth()

    def check_depth(self):
        """A VC's depth never exceeds the cells given to the port and not yet seen leave."""
        raw = int(self.dut.o_depth.value)
        for vc in range(NUM_VCS):
            depth = (raw >> (10 * vc)) & 0x3FF
            assert depth <= self.inside[vc], \
                f"cycle {self.cycle}: VC{vc} depth {depth} above the {self.inside[vc]} cells inside"

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=20000, what="traffic"):
        """Run until every expected TLP has left, or fail at the cycle watchdog."""
        for _ in range(limit):
            if self.idle():
                return
            await self.step()
        missing = [self.expected[u] for u in self.expected
                   if u not in self.sent_uids and u not in self.discardable][:8]
        raise AssertionError(f"watchdog: {what} still waiting after {limit} cycles: {missing}")

    def idle(self):
        if any(self.pending) or self.inflight is not None or self.copy_list:
            return False
        if any(self.local_q.values()) or any(v is not None for v in self.local_cur.values()):
            return False
        for queue in range(6):
            self.retire_intx(queue)
        done = self.sent_uids | self.discardable
        return all(u in done for u in self.expected)

    def check_discards(self):
        """Every TLP not sent was discarded: NP ones were returned for UR, all were counted."""
        lost = [self.expected[u] for u in self.expected if u not in self.sent_uids]
        for tlp in lost:
            assert tlp.uid in self.discardable, f"{tlp} vanished"
        want_ur = sorted((t.src, t.cells()[0]) for t in lost if t.cls == NP and not t.local)
        assert sorted(self.ur) == want_ur, \
            f"UR entries {len(self.ur)} do not match the {len(want_ur)} discarded requests"
        assert self.drops == len(lost), f"{self.drops} drops counted for {len(lost)} discarded TLPs"
        return len(lost)

    def finish(self):
        assert assertion_failures() == 0, "a design assertion failed, see the simulator log"

    def queued_uids(self):
        return [u for u in self.enq_order if u not in self.sent_uids]

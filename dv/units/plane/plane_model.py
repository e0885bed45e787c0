"""Ingress-buffer model and scoreboard for the crossbar plane."""
import collections
import os
import random

from cocotb.triggers import ReadOnly, RisingEdge

NCELLS_W = 4
PORT_W = 4
WAIT_W = 5
CELL_DATA_W = 256
META_W = 49
CELL_BITS = 3 + META_W + CELL_DATA_W
# Granted TLPs per input, 2 unless the bench is built with another GRANTS
PLANE_GRANTS = int(os.environ.get("PLANE_GRANTS", "2"))
# Credits per output, one per entry of the reorder buffer's skid FIFO
PLANE_CREDITS = 5
MAX_TLP_CELLS = 9

# Fixed latency from a taken input cell to the output, in cycles
PLANE_LATENCY = 2
# Cycles from a grant until the ingress buffer presents the first cell, by default
READ_DELAY = 2


def pack_cell(src, dst, seq, ncells, index, tlp_id):
    """Cell with its metadata, carrying the TLP number and cell index in its data."""
    meta = (src << 45) | (dst << 41) | (seq << 26) | (ncells << 7) | (ncells * 8)
    data = (tlp_id << 16) | index
    first = int(index == 0)
    last = int(index == ncells - 1)
    return (1 << 307) | (first << 306) | (last << 305) | (meta << CELL_DATA_W) | data


def to_int(handle):
    """Integer value of a signal, reading unknown bits as zero."""
    text = str(handle.value).lower().replace("x", "0").replace("z", "0")
    return int(text, 2)


class Tlp:
    def __init__(self, tlp_id, src, dst, ncells, seq, cycle):
        self.tlp_id = tlp_id
        self.src = src
        self.dst = dst
        self.ncells = ncells
        self.seq = seq
        self.pushed = cycle
        self.head_since = None
        self.granted = None
        self.next_cell = 0
        self.ready_at = None


class PlaneBench:
    """Drives the plane like the ingress buffers do and checks every output cell."""

    def __init__(self, dut, ports, seed):
        self.dut = dut
        self.ports = ports
        self.rng = random.Random(seed)
        self.log = dut._log
        self.cycle = 0
        self.next_id = 0
        self.enable = 1
        self.gap_prob = 0.0
        self.read_delay = READ_DELAY
        # Where set, the read delay of a grant that follows a grant of the same input in the
        # cycle before, as in an ingress reader whose descriptor fetch ahead needs a free cycle
        self.back_to_back_delay = None
        self.last_grant = [None] * ports
        # Chance per cycle that an output's skid FIFO passes a cell on and returns its credit
        self.credit_prob = [1.0] * ports
        # Where set, the output returns credits only in cycles that are a multiple of its period
        self.credit_period = [1] * ports
        self.reset_all()
        self.max_wait = 0
        self.wait_by_input = [0] * ports
        self.grants_by_input = [0] * ports
        self.cells_out = [0] * ports
        self.window_cells = [0] * ports
        self.window_cycles = 0
        self.grant_cycles = collections.defaultdict(list)

    def reset_all(self):
        n = self.ports
        self.fifos = [[collections.deque() for _ in range(n)] for _ in range(n)]
        self.granted = [collections.deque() for _ in range(n)]
        self.expected = collections.defaultdict(dict)
        self.out_tlp = [None] * n
        self.seq = [[0] * n for _ in range(n)]
        self.delivered_seq = [[None] * n for _ in range(n)]
        self.live = {}
        self.credits = [PLANE_CREDITS] * n
        self.skid = [0] * n
        self.paused = 0
        self.busy_before = False

    # Traffic
    def push(self, src, dst, ncells):
        tlp = Tlp(self.next_id, src, dst, ncells, self.seq[src][dst], self.cycle)
        self.next_id += 1
        self.seq[src][dst] = (self.seq[src][dst] + 1) % 4096
        fifo = self.fifos[src][dst]
        if not fifo:
            tlp.head_since = self.cycle + 1
        fifo.append(tlp)
        self.live[tlp.tlp_id] = tlp
        return tlp

    def queued(self, src):
        return sum(len(f) for f in self.fifos[src])

    def pending(self):
        return len(self.live)

    def oldest_wait(self):
        """Longest wait so far, counting heads of queue that are still not granted."""
        ages = [self.cycle - fifo[0].head_since for row in self.fifos for fifo in row if fifo]
        return max([self.max_wait] + ages)

    # Signals
    def drive(self):
        n = self.ports
        dut = self.dut
        req = 0
        cells = 0
        for i in range(n):
            for e in range(n):
                fifo = self.fifos[i][e]
                if fifo:
                    req |= 1 << (i * n + e)
                    cells |= fifo[0].ncells << ((i * n + e) * NCELLS_W)
        cell_flat = 0
        self.presented = [None] * n
        for i in range(n):
            if not self.granted[i]:
                continue
            tlp = self.granted[i][0]
            if tlp.ready_at > self.cycle or self.rng.random() < self.gap_prob:
                continue
            cell = pack_cell(i, tlp.dst, tlp.seq, tlp.ncells, tlp.next_cell, tlp.tlp_id)
            self.presented[i] = cell
            cell_flat |= cell << (i * CELL_BITS)
        dut.i_req_flat.value = req
        dut.i_req_cells_flat.value = cells
        dut.i_cell_flat.value = cell_flat
        dut.i_enable.value = self.enable

        # Skid FIFOs pass cells on at random and return a credit for each
        credit = 0
        for e in range(n):
            if self.cycle % self.credit_period[e]:
                continue
            if self.skid[e] and self.rng.random() < self.credit_prob[e]:
                self.skid[e] -= 1
                credit |= 1 << e
        self.credit_pulse = credit
        dut.i_out_credit.value = credit

    def drive_reset(self):
        self.dut.i_req_flat.value = 0
        self.dut.i_req_cells_flat.value = 0
        self.dut.i_cell_flat.value = 0
        self.dut.i_out_credit.value = 0
        self.credit_pulse = 0

    def sample(self):
        n = self.ports
        dut = self.dut
        t = self.cycle
        grant = int(dut.o_grant.value)
        grant_dst = int(dut.o_grant_dst_flat.value)
        ready = int(dut.o_cell_ready.value)
        out = to_int(dut.o_cell_flat)
        idle = int(dut.o_idle.value)
        waiting = int(dut.o_waiting_flat.value)

        # Checks on the outputs first, against cells taken two cycles ago
        expect = self.expected.pop(t, {})
        for e in range(n):
            cell = (out >> (e * CELL_BITS)) & ((1 << CELL_BITS) - 1)
            valid = cell >> 307
            if valid:
                assert e in expect, f"cycle {t}: unexpected cell at output {e}"
                assert cell == expect[e], f"cycle {t}: output {e} cell {cell:x} != {expect[e]:x}"
                self.check_output_order(e, cell)
                self.skid[e] += 1
                assert self.skid[e] <= PLANE_CREDITS, f"cycle {t}: skid FIFO of output {e} overflows"
                self.cells_out[e] += 1
                self.window_cells[e] += 1
            else:
                assert e not in expect, f"cycle {t}: output {e} missed a cell"
            count = (waiting >> (e * WAIT_W)) & ((1 << WAIT_W) - 1)
            assert count <= n, f"cycle {t}: waiting {count} at output {e}"

        # Grants: only a requested head, within the outstanding limit, none when disabled
        for i in range(n):
            if not (grant >> i) & 1:
                continue
            e = (grant_dst >> (i * PORT_W)) & ((1 << PORT_W) - 1)
            assert self.enable, f"cycle {t}: grant to input {i} while disabled"
            assert e < n and self.fifos[i][e], f"cycle {t}: input {i} granted empty output {e}"
            assert len(self.granted[i]) < PLANE_GRANTS, f"cycle {t}: input {i} over {PLANE_GRANTS} grants"
            tlp = self.fifos[i][e].popleft()
            tlp.granted = t
            delay = self.read_delay
            if self.back_to_back_delay is not None and self.last_grant[i] == t - 1:
                delay = self.back_to_back_delay
            self.last_grant[i] = t
            tlp.ready_at = t + delay
            wait = t - tlp.head_since
            self.max_wait = max(self.max_wait, wait)
            self.wait_by_input[i] = max(self.wait_by_input[i], wait)
            self.grants_by_input[i] += 1
            self.grant_cycles[i].append(t)
            if self.fifos[i][e]:
                self.fifos[i][e][0].head_since = t + 1
            self.granted[i].append(tlp)

        # Cells taken this cycle, each against a credit of its output
        for i in range(n):
            if not (ready >> i) & 1:
                if self.presented[i] is not None and not self.credits[self.granted[i][0].dst]:
                    self.paused += 1
                continue
            assert self.granted[i], f"cycle {t}: ready on input {i} with nothing granted"
            tlp = self.granted[i][0]
            assert self.credits[tlp.dst] > 0, f"cycle {t}: input {i} ready without a credit for output {tlp.dst}"
            if self.presented[i] is None:
                continue
            self.credits[tlp.dst] -= 1
            assert tlp.dst not in self.expected[t + PLANE_LATENCY], f"cycle {t}: two cells for output {tlp.dst}"
            self.expected[t + PLANE_LATENCY][tlp.dst] = self.presented[i]
            tlp.next_cell += 1
            if tlp.next_cell == tlp.ncells:
                self.granted[i].popleft()

        # Credits returned this cycle count from the next
        for e in range(n):
            if (self.credit_pulse >> e) & 1:
                self.credits[e] += 1

        # Idle only with nothing granted and no cell inside
        # The plane reports idle a cycle late, so compare with the cycle before
        if self.busy_before:
            assert not idle, f"cycle {t}: idle with TLPs in flight in the cycle before"
        self.busy_before = any(self.granted) or any(self.expected.values())

    def check_output_order(self, e, cell):
        data = cell & ((1 << CELL_DATA_W) - 1)
        tlp_id, index = data >> 16, data & 0xFFFF
        tlp = self.live[tlp_id]
        current = self.out_tlp[e]
        if current is None:
            assert index == 0, f"output {e}: TLP {tlp_id} starts at cell {index}"
            last = self.delivered_seq[tlp.src][e]
            expect_seq = 0 if last is None else (last + 1) % 4096
            assert tlp.seq == expect_seq, f"output {e}: TLP from {tlp.src} seq {tlp.seq}, expected {expect_seq}"
            self.out_tlp[e] = (tlp_id, 0)
        else:
            cur_id, cur_index = current
            assert tlp_id == cur_id and index == cur_index + 1, f"output {e}: TLP {tlp_id} cell {index} interleaved"
            self.out_tlp[e] = (tlp_id, index)
        if index == tlp.ncells - 1:
            self.out_tlp[e] = None
            self.delivered_seq[tlp.src][e] = tlp.seq
            del self.live[tlp_id]

    # Running
    async def step(self, traffic=None):
        await RisingEdge(self.dut.i_clk)
        self.cycle += 1
        self.drive()
        await ReadOnly()
        self.sample()
        self.window_cycles += 1
        if traffic is not None:
            traffic(self)

    async def run(self, cycles, traffic=None, label=""):
        for step in range(cycles):
            await self.step(traffic)
            if label and step and step % 2000 == 0:
                self.log.info("%s: cycle %d, %d TLPs in flight", label, step, self.pending())

    async def drain(self, limit=3000):
        for _ in range(limit):
            if not self.pending():
                break
            await self.step()
        assert not self.pending(), f"{self.pending()} TLPs not delivered after {limit} cycles"
        for _ in range(4):
            await self.step()
        assert int(self.dut.o_idle.value), "plane not idle after drain"

    async def reset(self, cycles=3, traffic=None):
        """Hold reset, then drive requests in the first cycle after it ends."""
        for _ in range(cycles):
            await RisingEdge(self.dut.i_clk)
            self.dut.i_rst_n.value = 0
            self.drive_reset()
            self.cycle += 1
            await ReadOnly()
            assert int(self.dut.o_grant.value) == 0, "grant during reset"
            assert int(self.dut.o_cell_ready.value) == 0, "ready during reset"
        await RisingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.reset_all()
        if traffic is not None:
            traffic(self)
        self.cycle += 1
        self.drive()
        await ReadOnly()
        self.sample()

    def start_window(self):
        self.window_cells = [0] * self.ports
        self.window_cycles = 0

    def rates(self):
        return [c / max(1, self.window_cycles) for c in self.window_cells]

"""Release copy rate of the reorder buffer under traffic of many sources."""

import collections
import os

import cocotb

from reseq_env import CELL_W, DEPTH_W, LANES, META_W, NUM_CLASSES, NUM_VCS, P, Env, field, \
    read_int, unpack_meta

# Line rate in cells a cycle for 9-cell writes
LINE_RATE = 2.53

# Cells a cycle that the output queue sends, one full beat
BEAT_CELLS = 4.0

# Cells in the copy's window
COPY_WINDOW = 32

# Output queue caps per class and descriptors per queue, of which the room counts all but
# DESC_MARGIN. With at least FLIGHT_TLPS counted descriptors free the room is the cells left,
# otherwise no more than the free counted descriptors.
QUEUE_CAPS = (128, 64, 64)
QUEUE_DESCRIPTORS = 20
DESC_MARGIN = 4
FLIGHT_TLPS = 12


class OutputQueueEnv(Env):
    """Models the output queue behind the copy: per-class caps, descriptors per queue and an
    output that sends whole TLPs at a full beat a cycle."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        for vc in range(NUM_VCS):
            for cls in range(NUM_CLASSES):
                self.tx_cap[vc][cls] = QUEUE_CAPS[cls]
                self.tx_drain[vc][cls] = 0
        self.link_rate = BEAT_CELLS
        self.link_budget = 0.0
        self.tx_tlps = []
        self.tx_open = {}
        self.tx_queue_tlps = [[0] * NUM_CLASSES for _ in range(NUM_VCS)]
        self.room_short = 0

    def _room_now(self):
        room = []
        for vc in range(NUM_VCS):
            for cls in range(NUM_CLASSES):
                cells = self.tx_cap[vc][cls] - self.tx_held[vc][cls]
                descriptors = QUEUE_DESCRIPTORS - DESC_MARGIN - self.tx_queue_tlps[vc][cls]
                if descriptors < FLIGHT_TLPS:
                    cells = min(cells, descriptors)
                room.append(max(0, min(cells, (1 << DEPTH_W) - 1)))
        self.room_short += int(room[0] < 9)
        return room

    def _drive_room(self, room):
        word = 0
        for queue, value in enumerate(room):
            word |= value << (queue * DEPTH_W)
        self.dut.tx_room.value = word

        # Send whole TLPs in arrival order, up to a beat a cycle
        self.link_budget = min(self.link_budget + self.link_rate, 4.0)
        while self.tx_tlps and self.link_budget >= 1.0:
            entry = self.tx_tlps[0]
            vc, cls, ncells, arrived, left = entry
            if arrived < ncells:
                break
            entry[4] += 1
            self.link_budget -= 1.0
            self.tx_held[vc][cls] -= 1
            if entry[4] == ncells:
                self.tx_tlps.pop(0)
                self.tx_queue_tlps[vc][cls] -= 1

    def _read_tx(self):
        word = read_int(self.dut.tx_cells)
        super()._read_tx()
        for lane in range(LANES):
            cell = field(word, lane * CELL_W, CELL_W)
            if not field(cell, 307, 1):
                continue
            meta = unpack_meta(field(cell, 256, META_W))
            vc, cls = meta["vc"], meta["cls"]
            if field(cell, 306, 1):
                entry = [vc, cls, meta["ncells"], 0, 0]
                self.tx_tlps.append(entry)
                self.tx_open[(vc, cls)] = entry
                self.tx_queue_tlps[vc][cls] += 1
                if self.tx_queue_tlps[vc][cls] > QUEUE_DESCRIPTORS:
                    self.error(f"output queue VC {vc} class {cls} given more than "
                               f"{QUEUE_DESCRIPTORS} TLPs")
            entry = self.tx_open.get((vc, cls))
            if entry is not None:
                entry[3] += 1


def make_env(dut, seed_offset):
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1")) * 1000 + seed_offset
    ports = int(os.environ.get("RESEQ_PORTS", "16"))
    planes = int(os.environ.get("RESEQ_PLANES", "4"))
    env = OutputQueueEnv(dut, seed, num_ports=ports, num_planes=planes, port_id=ports - 1)
    dut._log.info("seed %d, %d sources over %d planes", seed, ports - 1, planes)
    return env


def read_count(handle):
    """Read a vector or an integer variable, which some simulators return as a plain int."""
    value = handle.value
    return value if isinstance(value, int) else read_int(handle)


class CopyProbe:
    """Counts, cycle by cycle, where the copy of one egress spends its cycles."""

    def __init__(self, dut):
        self.copy = dut.u_dut.u_copy
        self.counts = collections.Counter()
        self.cycles = 0

    def sample(self):
        copy = self.copy
        self.cycles += 1
        queued = read_int(copy.count_r)
        window = read_int(copy.win_count_r)
        chosen = bin(read_int(copy.choose)).count("1")
        unread = bin(read_int(copy.unread_r)).count("1")
        lost = bin(read_int(copy.lost_r)).count("1")
        offered = read_count(copy.offered)
        released = bin(read_int(copy.i_rel_valid)).count("1")
        self.counts["queued TLPs"] += queued
        self.counts["window cells"] += window
        self.counts["reads chosen"] += chosen
        self.counts["unread cells"] += unread
        self.counts["reads lost"] += lost
        self.counts["cells offered"] += offered
        self.counts["TLPs released"] += released
        self.counts["cycles with no release"] += int(released == 0)
        self.counts["cycles with queue empty"] += int(queued == 0)
        self.counts["cycles with window full"] += int(window == COPY_WINDOW)
        self.counts["cycles with fewer reads than unread"] += int(chosen < min(4, unread))

    def report(self, log, label):
        for key, value in sorted(self.counts.items()):
            log.info("%s: %s %.2f a cycle", label, key, value / max(1, self.cycles))


async def measure(env, dut, label, warmup, window):
    probe = CopyProbe(dut)
    await env.run(warmup)
    start_out, start_in, start = env.cells_out, env.cells_in, env.cycle
    for _ in range(window):
        await env.step()
        probe.sample()
    span = env.cycle - start
    rate_in = (env.cells_in - start_in) / span
    rate_out = (env.cells_out - start_out) / span
    dut._log.info("%s: %.2f cells a cycle in, %.2f copied out, %d denies so far, posted room "
                  "short of 9 cells in %d cycles", label, rate_in, rate_out, env.denies,
                  env.room_short)
    probe.report(dut._log, label)
    return rate_out


@cocotb.test()
async def test_copy_rate_pinned_sources(dut):
    """Every other port sends 9-cell writes, each on its pinned plane, and the output queue
    drains a beat a cycle. The copy must keep up with line rate."""
    env = make_env(dut, 40)
    await env.start()
    env.gap_rate = 0.0
    env.plane_delay = (0, 2)
    egress = env.port_id
    sources = [src for src in range(env.num_ports) if src != egress]
    env.plane_choice = lambda tlp: ((egress - tlp.src - 1) % env.num_ports) % env.num_planes
    for index in range(6000 // 9):
        env.add_tlp(sources[index % len(sources)], 0, P, 9)
    rate = await measure(env, dut, "pinned sources", 300, 1500)
    await env.drain(40000, "pinned sources")
    env.finish("pinned sources")
    assert rate >= LINE_RATE, f"copy carried {rate:.2f} cells a cycle, line rate needs {LINE_RATE}"


@cocotb.test()
async def test_copy_rate_spread_sources(dut):
    """The same offered load with every TLP on a random plane, as adaptive spreading does."""
    env = make_env(dut, 41)
    await env.start()
    env.gap_rate = 0.0
    env.plane_delay = (0, 2)
    egress = env.port_id
    sources = [src for src in range(env.num_ports) if src != egress]
    for index in range(6000 // 9):
        env.add_tlp(sources[index % len(sources)], 0, P, 9)
    rate = await measure(env, dut, "spread sources", 300, 1500)
    await env.drain(40000, "spread sources")
    env.finish("spread sources")
    assert rate >= LINE_RATE, f"copy carried {rate:.2f} cells a cycle, line rate needs {LINE_RATE}"


@cocotb.test()
async def test_copy_keeps_descriptors(dut):
    """Mixed 1-cell and 9-cell writes into an output queue that drains slowly, so that its
    descriptors run short. The room rule must keep every queue within its 20 descriptors."""
    env = make_env(dut, 42)
    await env.start()
    env.gap_rate = 0.0
    env.plane_delay = (0, 2)
    env.link_rate = 0.3
    egress = env.port_id
    sources = [src for src in range(env.num_ports) if src != egress]
    for index in range(1500):
        env.add_tlp(sources[index % len(sources)], index % 2, P, 1 if index % 4 else 9)
    most = 0
    for _ in range(3000):
        await env.step()
        most = max(most, max(max(row) for row in env.tx_queue_tlps))
    dut._log.info("slow output: at most %d TLPs in one output queue, %d released", most,
                  env.released)
    env.link_rate = BEAT_CELLS
    await env.drain(40000, "slow output")
    env.finish("slow output")
    assert most >= FLIGHT_TLPS, f"the output queue never held {FLIGHT_TLPS} TLPs ({most})"

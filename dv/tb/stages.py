# Per-stage report of the measurement runs

import collections

import cocotb
from cocotb.triggers import RisingEdge, ReadOnly

from model.credits import may_send

# Packed field positions, counted from bit 0, from the package's struct layouts
RESV_REQ_BITS = 21
RESV_REQ_VALID = 20
RESV_REQ_VC = 19
RESV_REQ_CLS = 17
RESV_REQ_RETRY = 0
RESV_RSP_BITS = 18
RESV_RSP_VALID = 17
RESV_RSP_GRANT = 16
RESV_RSP_VC = 14
RESV_RSP_CLS = 12
CELL_META_BITS = 49
CELL_DATA_BITS = 256
CELL_VALID = 2 + CELL_META_BITS + CELL_DATA_BITS
CELL_FIRST = CELL_VALID - 1
CLASS_NAMES = ("P", "NP", "CPL")
AGE_LIMIT = 63
TLP_256_DATA_CREDITS = 16


def read(handle):
    """Integer value of a handle, unknown bits as zero."""
    value = handle.value
    try:
        return int(value)
    except ValueError:
        return int("".join("1" if ch == "1" else "0" for ch in str(value).lower()), 2)


def bit(value, position):
    return (value >> position) & 1


def child(handle, name):
    """A named port of a unit instance, or None when the unit does not have it."""
    try:
        return getattr(handle, name)
    except AttributeError:
        return None


class StageMonitor:
    """Samples the unit boundaries every cycle and prints what each stage did per window.

    Everything is read from unit ports named in the top level, so units that gain
    ports keep working, and a port that is missing is reported as not visible.
    """

    def __init__(self, h, window=2000, start=None, stride=4):
        self.h = h
        self.stride = stride
        self.log = h.log
        self.window = window
        self.num_ports = h.num_ports
        top = h.dut.u_switch
        self.ports = [top.g_port[p] for p in range(self.num_ports)]
        self.planes = []
        k = 0
        while True:
            try:
                self.planes.append(top.g_plane[k].u_plane)
            except (IndexError, AttributeError, KeyError):
                break
            k += 1
            if k >= 8:
                break
        self.num_planes = len(self.planes)
        self.missing = []
        self._bind()
        self.start = h.cycle if start is None else start
        self.totals = self._empty()
        self.current = self._empty()
        self.windows = []
        self.running = False
        self.ages = [[[0] * self.num_ports for _ in range(self.num_ports)] for _ in range(self.num_planes)]

        # Posted data credits the switch has not yet returned, counted from an idle start
        self.credit_base = [(read(c.fc_out["pd"][0]) - c.consumed["pd"][0]) % 4096 for c in h.controllers]

    # Handles
    def _need(self, unit, name, where):
        handle = child(unit, name)
        if handle is None:
            self.missing.append(f"{where}.{name}")
        return handle

    def _bind(self):
        n, planes = self.num_ports, self.num_planes
        self.resv_req = []
        self.resv_rsp = []
        self.plane_req_empty = []
        self.reseq_depth = []
        self.tx_depth = []
        self.tx_room = []
        self.tx_cell_ready = []
        self.release_cells = []
        for p, port in enumerate(self.ports):
            seq = self._need(port, "u_seq", f"g_port[{p}]")
            reseq = self._need(port, "u_reseq", f"g_port[{p}]")
            ibuf = self._need(port, "u_ibuf", f"g_port[{p}]")
            tx = self._need(port, "u_tx", f"g_port[{p}]")
            req = self._need(seq, "o_resv_req", f"g_port[{p}].u_seq")
            rsp = self._need(reseq, "o_resv_rsp", f"g_port[{p}].u_reseq")
            self.resv_req.append([req[e] for e in range(n)] if req is not None else None)
            self.resv_rsp.append([rsp[i] for i in range(n)] if rsp is not None else None)
            self.plane_req_empty.append(self._need(ibuf, "o_plane_empty", f"g_port[{p}].u_ibuf"))
            depth = self._need(reseq, "o_depth", f"g_port[{p}].u_reseq")
            self.reseq_depth.append([depth[v] for v in range(2)] if depth is not None else None)
            depth = self._need(tx, "o_depth", f"g_port[{p}].u_tx")
            self.tx_depth.append([depth[v] for v in range(2)] if depth is not None else None)
            room = self._need(tx, "o_room", f"g_port[{p}].u_tx")
            self.tx_room.append([[room[v][c] for c in range(3)] for v in range(2)] if room is not None else None)
            self.tx_cell_ready.append(self._need(tx, "o_cell_ready", f"g_port[{p}].u_tx"))
            cells = self._need(reseq, "o_tx_cell", f"g_port[{p}].u_reseq")
            self.release_cells.append([cells[c] for c in range(4)] if cells is not None else None)
        self.pl_req = []
        self.pl_grant = []
        self.pl_grant_dst = []
        self.pl_cell_in = []
        self.pl_cell_ready = []
        self.pl_cell_out = []
        for k, plane in enumerate(self.planes):
            where = f"g_plane[{k}].u_plane"
            req = self._need(plane, "i_req", where)
            self.pl_req.append([req[i] for i in range(n)] if req is not None else None)
            self.pl_grant.append(self._need(plane, "o_grant", where))
            dst = self._need(plane, "o_grant_dst", where)
            self.pl_grant_dst.append([dst[i] for i in range(n)] if dst is not None else None)
            cell = self._need(plane, "i_cell", where)
            self.pl_cell_in.append([cell[i] for i in range(n)] if cell is not None else None)
            self.pl_cell_ready.append(self._need(plane, "o_cell_ready", where))
            cell = self._need(plane, "o_cell", where)
            self.pl_cell_out.append([cell[j] for j in range(n)] if cell is not None else None)
        if self.missing:
            self.log.warning("stage report: not visible at the unit boundaries: %s", ", ".join(self.missing))

    def _empty(self):
        n, planes = self.num_ports, self.num_planes
        return {
            "cycles": 0,
            "resv_req": collections.Counter(),
            "resv_retry": collections.Counter(),
            "resv_grant": collections.Counter(),
            "resv_deny": collections.Counter(),
            "ready_any": [0] * n,
            "ready_fifos": [0] * n,
            "in_busy": [[0] * n for _ in range(planes)],
            "in_idle_waiting": [[0] * n for _ in range(planes)],
            "in_not_ready": [[0] * n for _ in range(planes)],
            "out_busy": [[0] * n for _ in range(planes)],
            "out_idle_waiting": [[0] * n for _ in range(planes)],
            "grants": [0] * planes,
            "waiting_inputs": [0] * planes,
            "aged_cycles": [0] * planes,
            "aged_pairs": [0] * planes,
            "age_cycles": 0,
            "oldest_max": [0] * planes,
            "reseq_depth": [[0, 0] for _ in range(n)],
            "reseq_max": [0] * n,
            "tx_depth": [[0, 0] for _ in range(n)],
            "tx_max": [0] * n,
            "room_short": [0] * n,
            "cell_ready_low": [0] * n,
            "release_cells": [0] * n,
            "reseq_held": [0] * n,
            "tx_beats": [0] * n,
            "tx_idle_queued": [0] * n,
            "credit_short": [0] * n,
            "ingress_held": [0] * n,
        }

    # Sampling
    def begin(self):
        self.running = True
        cocotb.start_soon(self._run())

    def stop(self):
        self.running = False

    async def _run(self):
        clk = self.h.dut.i_clk
        while self.running:
            await RisingEdge(clk)
            await ReadOnly()
            if self.h.cycle < self.start:
                continue
            self._ages(self.current)
            if (self.h.cycle - self.start) % self.stride:
                continue
            self._sample(self.current)
            if self.current["cycles"] * self.stride >= self.window:
                self._close_window()

    def _close_window(self):
        self.windows.append(self.current)
        span = self.current["cycles"] * self.stride
        self.report(self.current, f"window {len(self.windows)} (cycles {self.h.cycle - span - self.start} "
                                  f"to {self.h.cycle - self.start} of the measurement)")
        self._merge(self.current)
        self.current = self._empty()

    def _merge(self, stats):
        total = self.totals
        for key, value in stats.items():
            if isinstance(value, collections.Counter):
                total[key].update(value)
            elif isinstance(value, int):
                total[key] += value
            elif value and isinstance(value[0], list):
                for row_total, row in zip(total[key], value):
                    for index, item in enumerate(row):
                        row_total[index] += item
            else:
                for index, item in enumerate(value):
                    total[key][index] = max(total[key][index], item) if key.endswith("_max") \
                        else total[key][index] + item

    def _ages(self, s):
        """Track, every cycle, how long each plane request has waited without a grant."""
        n = self.num_ports
        s["age_cycles"] += 1
        for k in range(self.num_planes):
            if self.pl_req[k] is None or self.pl_grant[k] is None:
                continue
            ages = self.ages[k]
            grant = read(self.pl_grant[k])
            if grant and self.pl_grant_dst[k] is not None:
                for i in range(n):
                    if bit(grant, i):
                        ages[i][read(self.pl_grant_dst[k][i]) & 0xF] = 0
            aged = 0
            oldest = 0
            for i in range(n):
                request = read(self.pl_req[k][i])
                row = ages[i]
                for e in range(n):
                    if bit(request, e):
                        row[e] += 1
                        if row[e] >= AGE_LIMIT:
                            aged += 1
                        if row[e] > oldest:
                            oldest = row[e]
                    elif row[e]:
                        row[e] = 0
            if aged:
                s["aged_cycles"][k] += 1
                s["aged_pairs"][k] += aged
            s["oldest_max"][k] = max(s["oldest_max"][k], oldest)

    def _sample(self, s):
        n = self.num_ports
        s["cycles"] += 1

        # Reservation requests and answers per stream (ingress, egress, VC, class)
        for i in range(n):
            handles = self.resv_req[i]
            if handles is None:
                continue
            for e in range(n):
                value = read(handles[e])
                if bit(value, RESV_REQ_VALID):
                    stream = (i, e, bit(value, RESV_REQ_VC), (value >> RESV_REQ_CLS) & 3)
                    s["resv_req"][stream] += 1
                    if bit(value, RESV_REQ_RETRY):
                        s["resv_retry"][stream] += 1
        for e in range(n):
            handles = self.resv_rsp[e]
            if handles is None:
                continue
            for i in range(n):
                value = read(handles[i])
                if bit(value, RESV_RSP_VALID):
                    stream = (i, e, bit(value, RESV_RSP_VC), (value >> RESV_RSP_CLS) & 3)
                    s["resv_grant" if bit(value, RESV_RSP_GRANT) else "resv_deny"][stream] += 1

        # Ready FIFOs as the ingress shows them to the planes
        for i in range(n):
            handle = self.plane_req_empty[i]
            if handle is not None and read(handle) != (1 << self.num_planes) - 1:
                s["ready_any"][i] += 1

        # Plane inputs and outputs while work waits
        for k in range(self.num_planes):
            requests = [read(h) for h in self.pl_req[k]] if self.pl_req[k] else [0] * n
            wanted = 0
            for value in requests:
                wanted |= value
            cell_ready = read(self.pl_cell_ready[k]) if self.pl_cell_ready[k] is not None else (1 << n) - 1
            grant = read(self.pl_grant[k]) if self.pl_grant[k] is not None else 0
            s["grants"][k] += bin(grant).count("1")
            s["waiting_inputs"][k] += sum(1 for value in requests if value)
            for i in range(n):
                s["ready_fifos"][i] += bin(requests[i]).count("1")
            for i in range(n):
                valid = bit(read(self.pl_cell_in[k][i]), CELL_VALID) if self.pl_cell_in[k] else 0
                if valid:
                    s["in_busy"][k][i] += 1
                elif requests[i]:
                    s["in_idle_waiting"][k][i] += 1
                if requests[i] and not bit(cell_ready, i):
                    s["in_not_ready"][k][i] += 1
            for j in range(n):
                valid = bit(read(self.pl_cell_out[k][j]), CELL_VALID) if self.pl_cell_out[k] else 0
                if valid:
                    s["out_busy"][k][j] += 1
                elif bit(wanted, j):
                    s["out_idle_waiting"][k][j] += 1

        # Ingress posted data credits held by TLPs not yet freed
        for i, controller in enumerate(self.h.controllers):
            returned = (read(controller.fc_out["pd"][0]) - self.credit_base[i]) % 4096
            s["ingress_held"][i] += (controller.consumed["pd"][0] - returned) % 4096

        # Reorder buffer, release copy, output queue and link
        for e in range(n):
            reseq = [read(h) for h in self.reseq_depth[e]] if self.reseq_depth[e] else [0, 0]
            tx = [read(h) for h in self.tx_depth[e]] if self.tx_depth[e] else [0, 0]
            for v in range(2):
                s["reseq_depth"][e][v] += reseq[v]
                s["tx_depth"][e][v] += tx[v]
            s["reseq_max"][e] = max(s["reseq_max"][e], sum(reseq))
            s["tx_max"][e] = max(s["tx_max"][e], sum(tx))
            if self.tx_room[e] is not None and read(self.tx_room[e][0][0]) < 9:
                s["room_short"][e] += 1
            if self.tx_cell_ready[e] is not None and not read(self.tx_cell_ready[e]):
                s["cell_ready_low"][e] += 1
            released = 0
            if self.release_cells[e] is not None:
                released = sum(bit(read(h), CELL_VALID) for h in self.release_cells[e])
            s["release_cells"][e] += released
            if sum(reseq) and not released:
                s["reseq_held"][e] += 1
            controller = self.h.controllers[e]
            if read(controller.tx_valid):
                s["tx_beats"][e] += 1
            elif sum(tx):
                s["tx_idle_queued"][e] += 1
            if not (may_send(controller.partner_limit["ph"][0], controller.partner_received["ph"][0], 1, 8)
                    and may_send(controller.partner_limit["pd"][0], controller.partner_received["pd"][0],
                                 TLP_256_DATA_CREDITS, 12)):
                s["credit_short"][e] += 1

    # Report
    def report(self, s, title):
        cycles = max(s["cycles"], 1)
        n, planes = self.num_ports, self.num_planes
        log = self.log

        def pct(value, base=cycles):
            return 100.0 * value / max(base, 1)

        requests = sum(s["resv_req"].values())
        retries = sum(s["resv_retry"].values())
        grants = sum(s["resv_grant"].values())
        denies = sum(s["resv_deny"].values())
        log.info("stage report, %s, %d cycles sampled one in %d", title, cycles, self.stride)
        log.info("  reservations per sampled cycle: %.2f requests (%.2f retries), %.2f granted, %.2f denied "
                 "(%.1f%% of answers)", requests / cycles, retries / cycles, grants / cycles, denies / cycles,
                 pct(denies, grants + denies))
        by_class = collections.Counter()
        for (i, e, vc, cls), count in s["resv_deny"].items():
            by_class[(vc, cls)] += count
        if by_class:
            log.info("  denies by VC and class: %s", ", ".join(
                f"VC{vc} {CLASS_NAMES[cls] if cls < 3 else cls} {count}" for (vc, cls), count in sorted(by_class.items())))
        worst = s["resv_deny"].most_common(4)
        if worst:
            log.info("  most denied streams: %s", ", ".join(
                f"{i}->{e} VC{vc} {CLASS_NAMES[cls] if cls < 3 else cls}: {count} denies of "
                f"{s['resv_req'][(i, e, vc, cls)]}" for (i, e, vc, cls), count in worst))
        deny_egress = collections.Counter()
        for (i, e, vc, cls), count in s["resv_deny"].items():
            deny_egress[e] += count
        log.info("  sampled denies per egress: %s", " ".join(f"{deny_egress[e]}" for e in range(n)))
        log.info("  ingress posted VC0 data credits held by buffered TLPs, mean per port: %s",
                 " ".join(f"{v / cycles:.0f}" for v in s["ingress_held"]))
        log.info("  non-empty ready FIFOs (plane, egress) per ingress, mean: %s",
                 " ".join(f"{v / cycles:.1f}" for v in s["ready_fifos"]))
        log.info("  ingress with a ready TLP for some plane, %% of cycles: %s",
                 " ".join(f"{pct(v):.0f}" for v in s["ready_any"]))
        for k in range(planes):
            in_busy = sum(s["in_busy"][k])
            in_idle = sum(s["in_idle_waiting"][k])
            not_ready = sum(s["in_not_ready"][k])
            out_busy = sum(s["out_busy"][k])
            out_idle = sum(s["out_idle_waiting"][k])
            log.info("  plane %d: %.2f cells a cycle, inputs carrying %.0f%%, inputs idle with a request %.0f%%, "
                     "input not ready with a request %.0f%%, outputs idle while requested %.0f%%, "
                     "%.2f grants and %.1f requesting inputs a cycle",
                     k, out_busy / cycles, pct(in_busy, n * cycles), pct(in_idle, n * cycles),
                     pct(not_ready, n * cycles), pct(out_idle, n * cycles),
                     s["grants"][k] / cycles, s["waiting_inputs"][k] / cycles)
        age_cycles = max(s["age_cycles"], 1)
        log.info("  requests waiting %d cycles or more (the plane's aging claim), %% of cycles per plane: %s; "
                 "mean such pairs: %s; longest wait: %s", AGE_LIMIT,
                 " ".join(f"{pct(v, age_cycles):.0f}" for v in s["aged_cycles"]),
                 " ".join(f"{v / age_cycles:.1f}" for v in s["aged_pairs"]),
                 " ".join(str(v) for v in s["oldest_max"]))
        log.info("  reorder depth, mean cells VC0 per egress: %s",
                 " ".join(f"{s['reseq_depth'][e][0] / cycles:.0f}" for e in range(n)))
        log.info("  reorder depth, max cells per egress: %s", " ".join(str(v) for v in s["reseq_max"]))
        log.info("  reorder buffer holding cells with none released, %% of cycles: %s",
                 " ".join(f"{pct(v):.0f}" for v in s["reseq_held"]))
        log.info("  release copy, cells a cycle per egress: %s",
                 " ".join(f"{v / cycles:.2f}" for v in s["release_cells"]))
        log.info("  output queue, mean cells VC0 per egress: %s",
                 " ".join(f"{s['tx_depth'][e][0] / cycles:.0f}" for e in range(n)))
        log.info("  output queue room for posted VC0 under 9 cells, %% of cycles: %s",
                 " ".join(f"{pct(v):.0f}" for v in s["room_short"]))
        log.info("  output queue not taking release cells, %% of cycles: %s",
                 " ".join(f"{pct(v):.0f}" for v in s["cell_ready_low"]))
        log.info("  transmit beats, %% of cycles: %s", " ".join(f"{pct(v):.0f}" for v in s["tx_beats"]))
        log.info("  transmit idle with cells queued, %% of cycles: %s",
                 " ".join(f"{pct(v):.0f}" for v in s["tx_idle_queued"]))
        log.info("  link partner short of posted credits for a 256-byte write, %% of cycles: %s",
                 " ".join(f"{pct(v):.0f}" for v in s["credit_short"]))

    def finish(self):
        self.stop()
        if self.current["cycles"]:
            self._close_window()
        self.report(self.totals, "whole measurement")

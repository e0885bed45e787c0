"""Balancer model: plane states, drain, lookup rules and the greedy plan."""
import random

from cocotb.triggers import ReadOnly, RisingEdge

ACTIVE, DRAINING, DISABLED = 0, 1, 2
STATE_NAMES = {ACTIVE: "ACTIVE", DRAINING: "DRAINING", DISABLED: "DISABLED"}
NUM_BUCKETS = 256
NUM_SEGS = 2
DRAIN_HOLD = 4
REQ_BITS = 14
RSP_BITS = 3
PROF_BITS = 18
COUNT_MAX = (1 << 24) - 1
# Cycles after a window end by which the plan is written in every test that checks rows exactly
PLAN_SETTLE = 150


def primary(h, accept):
    """The (h mod n)-th accepting plane."""
    planes = sorted(accept)
    return planes[h % len(planes)]


def next_accepting(last, accept, planes):
    for step in range(1, planes):
        k = (last + step) % planes
        if k in accept:
            return k
    return last


def reduce_share(share, fill):
    if fill == 1:
        return share >> 1
    if fill == 2:
        return (share * 171) >> 8
    return share - (share >> 2)


class Token:
    """A TLP bound to a plane, as seen by the sequencer, ingress buffer and plane."""

    def __init__(self, port, plane, start, rng, push_choices):
        self.port = port
        self.plane = plane
        self.start = start
        self.push = start + rng.choice(push_choices)
        self.grant = self.push + rng.randint(0, 6)
        self.done = self.grant + rng.randint(1, 12)


class BalBench:
    def __init__(self, dut, ports, planes, seed):
        self.dut = dut
        self.ports = ports
        self.planes = planes
        self.group = NUM_BUCKETS // ports
        self.lanes = ports * NUM_SEGS
        self.rng = random.Random(seed)
        self.log = dut._log
        self.enable = (1 << planes) - 1
        self.adaptive = 0
        self.window = 0
        self.tolerance = 0
        self.pair_limit = 0
        self.congested = [[0] * ports for _ in range(planes)]
        self.busy_noise = 0.0
        self.loose = False
        self.push_choices = (1, 2, 3, 6, 9)
        self.reset_model()

    def reset_model(self):
        p = self.planes
        self.cycle = 0
        self.state = [ACTIVE] * p
        self.hold = [0] * p
        self.refused = set()
        self.events_disabled = 0
        self.event_refused = 0
        self.fill = [1] * NUM_BUCKETS
        self.entries = [[0] * p for _ in range(NUM_BUCKETS)]
        self.ptr = [0] * NUM_BUCKETS
        self.counts = [0] * NUM_BUCKETS
        self.window_count = 0
        self.plan_at = None
        self.planned = None
        self.tokens = []
        self.req_now = [None] * self.lanes
        self.req_prev = [None] * self.lanes
        self.rsp_expect = [None] * self.lanes
        self.prof_now = [None] * self.lanes
        self.answers = []
        self.checked = 0
        self.disable_count = 0
        # The balancer registers its settings, so logic sees the values driven a cycle before
        self.last_driven = self.settings()
        self.apply_settings(self.last_driven)

    def settings(self):
        return (self.enable, self.adaptive, self.window, self.tolerance, self.pair_limit)

    def apply_settings(self, values):
        (self.seen_enable, self.seen_adaptive, self.seen_window, self.seen_tolerance,
         self.seen_pair_limit) = values

    def accept(self):
        return {k for k in range(self.planes) if self.state[k] == ACTIVE}

    # Stimulus for the coming cycle
    def lookup(self, port, lane, h, egress, vc):
        self.req_now[port * NUM_SEGS + lane] = (port * self.group + h, egress, vc)

    def profile(self, port, lane, h, nbytes):
        self.prof_now[port * NUM_SEGS + lane] = (port * self.group + h, nbytes)

    def drive(self):
        dut = self.dut
        req = 0
        for index, item in enumerate(self.req_now):
            if item is not None:
                bucket, egress, vc = item
                word = (1 << 13) | (bucket << 5) | (egress << 1) | vc
                req |= word << (index * REQ_BITS)
        prof = 0
        for index, item in enumerate(self.prof_now):
            if item is not None:
                bucket, nbytes = item
                prof |= ((1 << 17) | (bucket << 9) | nbytes) << (index * PROF_BITS)
        bind = 0
        empty = (1 << (self.ports * self.planes)) - 1
        idle = (1 << self.planes) - 1
        t = self.cycle
        for token in self.tokens:
            bit = token.port * self.planes + token.plane
            if token.start < t <= token.push:
                bind |= 1 << bit
            if token.push <= t <= token.grant:
                empty &= ~(1 << bit)
            if token.grant <= t <= token.done:
                idle &= ~(1 << token.plane)
        for k in range(self.planes):
            if self.rng.random() < self.busy_noise:
                idle &= ~(1 << k)
        self.drain_inputs = (bind, empty, idle)
        cong = 0
        for k in range(self.planes):
            for e in range(self.ports):
                if self.congested[k][e]:
                    cong |= 1 << (k * self.ports + e)
        dut.i_req_flat.value = req
        dut.i_prof_flat.value = prof
        dut.i_bind_pending_flat.value = bind
        dut.i_ready_empty_flat.value = empty
        dut.i_plane_idle.value = idle
        dut.i_congested_flat.value = cong
        dut.i_plane_enable.value = self.enable
        dut.i_vc_adaptive.value = self.adaptive
        dut.i_prof_window.value = self.window
        dut.i_tolerance.value = self.tolerance
        dut.i_pair_limit.value = self.pair_limit
        self.apply_settings(self.last_driven)
        self.last_driven = self.settings()

    # Checks of cycle t, then the model's step to t+1
    def sample(self):
        dut = self.dut
        t = self.cycle
        states = int(dut.o_plane_state_flat.value)
        for k in range(self.planes):
            got = (states >> (2 * k)) & 3
            assert got == self.state[k], \
                f"cycle {t}: plane {k} is {STATE_NAMES.get(got, got)}, expected {STATE_NAMES[self.state[k]]}"
        enable = int(dut.o_plane_enable.value)
        expect_enable = sum(1 << k for k in range(self.planes) if self.state[k] != DISABLED)
        assert enable == expect_enable, f"cycle {t}: plane enables {enable:b}, expected {expect_enable:b}"
        assert int(dut.o_plane_disabled_event.value) == self.events_disabled, f"cycle {t}: disabled event"
        assert int(dut.o_disable_refused_event.value) == self.event_refused, f"cycle {t}: refused event"

        rsp = int(dut.o_rsp_flat.value)
        inflight = set()
        for index in range(self.lanes):
            word = (rsp >> (index * RSP_BITS)) & 7
            valid, plane = word >> 2, word & 3
            expect = self.rsp_expect[index]
            assert valid == (expect is not None), f"cycle {t}: lane {index} valid {valid}"
            if not valid:
                continue
            assert self.state[plane] == ACTIVE, f"cycle {t}: lane {index} answered plane {plane} that is not ACTIVE"
            if expect[0] is not None:
                assert plane == expect[0], f"cycle {t}: lane {index} plane {plane}, expected {expect[0]} for {expect[1]}"
                self.checked += 1
            inflight.add(plane)
            self.answers.append((t, index, plane, expect[1]))
            self.tokens.append(Token(index // NUM_SEGS, plane, t, self.rng, self.push_choices))

        # Plane states
        bind, empty, idle = self.drain_inputs
        stop = {k for k in range(self.planes) if self.state[k] == ACTIVE and not (self.seen_enable >> k) & 1}
        staying = {k for k in range(self.planes) if self.state[k] == ACTIVE} - stop
        keep = {min(stop)} if not staying and stop else set()
        new_state = list(self.state)
        disabled_event = 0
        for k in range(self.planes):
            quiet = k not in inflight and (idle >> k) & 1
            for p in range(self.ports):
                bit = p * self.planes + k
                quiet = quiet and not (bind >> bit) & 1 and (empty >> bit) & 1
            # A plane returns to service on the enable as written, a cycle before the others see it
            en = (self.enable >> k) & 1
            if self.state[k] == ACTIVE:
                if k in stop and k not in keep:
                    new_state[k] = DRAINING
            elif self.state[k] == DRAINING:
                if en:
                    new_state[k] = ACTIVE
                elif quiet and self.hold[k] == DRAIN_HOLD - 1:
                    new_state[k] = DISABLED
                    disabled_event |= 1 << k
                    self.disable_count += 1
                    live = [tok for tok in self.tokens if tok.plane == k and tok.done >= t]
                    assert not live, f"cycle {t}: plane {k} disabled with TLPs bound to it"
            elif en:
                new_state[k] = ACTIVE
            self.hold[k] = self.hold[k] + 1 if (self.state[k] == DRAINING and quiet and new_state[k] == DRAINING) else 0
        newly = keep - self.refused
        self.event_refused = int(bool(newly))
        self.refused = (self.refused | keep) & {k for k in range(self.planes) if not (self.seen_enable >> k) & 1}
        self.events_disabled = disabled_event
        accept = {k for k in self.accept() if new_state[k] == ACTIVE}
        self.state = new_state

        # Lookups of cycle t-1 answered in t+1, with the accepting planes of t+1
        expect_next = [None] * self.lanes
        for port in range(self.ports):
            carry = None
            for lane in range(NUM_SEGS):
                index = port * NUM_SEGS + lane
                item = self.req_prev[index]
                if item is None:
                    continue
                bucket, egress, vc = item
                h = bucket % self.group
                first = primary(h, accept)
                if not (self.seen_adaptive >> vc) & 1:
                    expect_next[index] = (first, item)
                    continue
                if self.loose:
                    expect_next[index] = (None, item)
                    continue
                fill = self.fill[bucket]
                cand = [first] + self.entries[bucket][1:fill]
                valid = [k in accept for k in cand]
                calm = [v and not self.congested[k][egress] for v, k in zip(valid, cand)]
                usable = calm if any(calm) else valid
                start = self.ptr[bucket]
                if carry is not None and carry[0] == bucket:
                    start = carry[1]
                if start >= fill:
                    start = 0
                pos = next(j % self.planes for j in range(start, start + self.planes)
                           if j % self.planes < fill and usable[j % self.planes])
                expect_next[index] = (cand[pos], item)
                self.ptr[bucket] = (pos + 1) % self.planes
                carry = (bucket, self.ptr[bucket])
        self.rsp_expect = expect_next
        self.req_prev = self.req_now
        self.req_now = [None] * self.lanes

        # Profiler and plan
        adds = [0] * NUM_BUCKETS
        for item in self.prof_now:
            if item is not None:
                adds[item[0]] += item[1]
        self.prof_now = [None] * self.lanes
        window_end = self.seen_window and self.window_count >= self.seen_window - 1
        if window_end:
            snapshot = list(self.counts)
            self.counts = [min(a, COUNT_MAX) for a in adds]
            self.fill = [1] * NUM_BUCKETS
            self.planned = self.plan(snapshot, accept)
            self.plan_at = t + PLAN_SETTLE
            self.window_count = 0
        elif not self.seen_window:
            self.counts = [min(a, COUNT_MAX) for a in adds]
            self.window_count = 0
        else:
            self.counts = [min(c + a, COUNT_MAX) for c, a in zip(self.counts, adds)]
            self.window_count += 1
        if self.plan_at is not None and t >= self.plan_at:
            for bucket, plane in self.planned:
                self.entries[bucket][self.fill[bucket]] = plane
                self.fill[bucket] += 1
            self.plan_at = None

        self.tokens = [tok for tok in self.tokens if tok.done >= t]

    def plan(self, snapshot, accept):
        """Greedy plan of one window: the pairs in the order they are written."""
        threshold = ((self.seen_tolerance * self.seen_window) >> 1) & COUNT_MAX
        shares = list(snapshot)
        fill = [1] * NUM_BUCKETS
        last = {}
        pairs = []
        while True:
            best = max(range(NUM_BUCKETS), key=lambda b: (shares[b], -b))
            share = shares[best]
            if share <= threshold or len(pairs) == self.seen_pair_limit:
                break
            if fill[best] >= len(accept):
                shares[best] = 0
                continue
            prev = last.get(best, primary(best % self.group, accept))
            plane = next_accepting(prev, accept, self.planes)
            pairs.append((best, plane))
            last[best] = plane
            shares[best] = reduce_share(share, fill[best])
            fill[best] += 1
        return pairs

    def planning(self):
        return self.plan_at is not None

    # Running
    async def step(self, stimulus=None):
        if stimulus is not None:
            stimulus(self)
        await RisingEdge(self.dut.i_clk)
        self.cycle += 1
        self.drive()
        await ReadOnly()
        self.sample()

    async def run(self, cycles, stimulus=None, label=""):
        for step in range(cycles):
            await self.step(stimulus)
            if label and step and step % 1000 == 0:
                self.log.info("%s: cycle %d, %d answers checked", label, step, self.checked)

    async def reset(self, cycles=3):
        dut = self.dut
        for _ in range(cycles):
            await RisingEdge(dut.i_clk)
            dut.i_rst_n.value = 0
        await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.reset_model()
        self.drive()
        await ReadOnly()
        self.sample()

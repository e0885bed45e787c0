# Random traffic generators

from model import tlp as T


class TrafficGenerator:
    """Random writes and reads between ports, with completions from the responders."""

    def __init__(self, harness, vcs=(0,), ro_chance=0.0, ido_chance=0.0, read_chance=0.25,
                 sizes=(4, 8, 32, 64, 128, 256), sources=None, destinations=None):
        self.h = harness
        self.vcs = vcs
        self.ro_chance = ro_chance
        self.ido_chance = ido_chance
        self.read_chance = read_chance
        self.sizes = sizes
        self.sources = sources or list(range(harness.num_ports))
        self.destinations = destinations or list(range(harness.num_ports))
        self.tags = {}
        self.sent = 0

    def tc_for(self, vc):
        # Odd traffic classes map to VC1 once the map is programmed
        return self.h.rng.choice([0, 2, 4, 6] if vc == 0 else [1, 3, 5, 7])

    def one(self, src=None, dst=None):
        h = self.h
        rng = h.rng
        src = rng.choice(self.sources) if src is None else src
        choices = [d for d in self.destinations if d != src]
        if src != h.model.upstream:
            choices = [d for d in choices]
        dst = rng.choice(choices) if dst is None else dst
        vc = rng.choice(self.vcs)
        tc = self.tc_for(vc)
        ro = rng.random() < self.ro_chance
        ido = rng.random() < self.ido_chance
        base_id = h.port_id(src)
        rid = base_id | rng.randrange(8) if ido else base_id
        tag = self.tags.get(src, 0)
        self.tags[src] = (tag + 1) % 256
        offset = rng.randrange(0, 0x10000, 64)
        length = rng.choice(self.sizes)
        self.sent += 1
        if rng.random() < self.read_chance:
            length = min(length, 128)
            return h.read(src, dst, offset, length, tag=tag, tc=tc, ro=ro, ido=ido, rid=rid)
        return h.write(src, dst, offset, length, tag=tag, tc=tc, ro=ro, ido=ido, rid=rid)

    def burst(self, count):
        for _ in range(count):
            self.one()


# Line-rate posted writes
PAYLOAD = 256
WRITE_BYTES = 16 + PAYLOAD + 8
LINE_RATE_BYTES = 78.75
HOST_FAR_MEMORY = 1 << 44


def far_address(h, port, offset=0):
    """A 64-bit address that routes to the port, so that every write carries a 4-dword header."""
    if port == h.model.upstream:
        return HOST_FAR_MEMORY + offset
    return h.pref_window(port) + offset


def line_rate_write(h, src, dst, index):
    """The index-th 256-byte write of a line-rate stream, 280 bytes on the link with framing."""
    offset = (index * PAYLOAD) % 0x100000
    return T.mem_write(far_address(h, dst, offset), bytes([index & 0xFF]) * PAYLOAD, h.port_id(src),
                       tag=index % 256)


def uniform_destinations(rng, ports, src, count, excluded=()):
    """Egress ports drawn with equal chance from every port but the source and the excluded ones."""
    choices = [d for d in range(ports) if d != src and d not in excluded]
    return [rng.choice(choices) for _ in range(count)]


def derangements(rng, ports, count):
    """Random permutations with no fixed point, one per step, drawn by rejection.

    Each port's destination is then uniform over the other ports, and no two ports
    target the same egress in one step.
    """
    steps = []
    order = list(range(ports))
    while len(steps) < count:
        rng.shuffle(order)
        if all(order[p] != p for p in range(ports)):
            steps.append(list(order))
    return steps

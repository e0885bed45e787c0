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

"""Reference model of the receive unit: TLP encoding, checks, routing, credits."""
from dataclasses import dataclass, field

NUM_PORTS = 16
GROUP = 256 // NUM_PORTS

ACT_FWD, ACT_BCAST, ACT_LOCAL, ACT_UR, ACT_DROP = range(5)
ACT_NAMES = ("FWD", "BCAST", "LOCAL", "UR", "DROP")
ERR_NONE, ERR_MALFORMED, ERR_OVERFLOW, ERR_UR, ERR_UNEXP_CPL, ERR_POISONED = range(6)
CLS_P, CLS_NP, CLS_CPL = range(3)
ROLE_DOWN, ROLE_UP, ROLE_ISW = range(3)

# Credit budgets per VC, class order P, NP, CPL
HDR_LIMIT = ((80, 64, 64), (16, 10, 8))
DATA_LIMIT = ((320, 16, 184), (256, 4, 32))
CELL_BUDGET = ((280, 80, 188), (152, 14, 28))
RX_CELLS = 764
OVERFLOW_RESERVE = 22
HDR_MOD = 256
DATA_MOD = 4096

# Message routing subfield and codes
MR_TO_ROOT, MR_ADDR, MR_ID, MR_BCAST, MR_LOCAL, MR_GATHER = 0, 1, 2, 3, 4, 5
CODE_ASSERT_INTA = 0x20
CODE_PME_TURN_OFF = 0x19
CODE_PME_TO_ACK = 0x1B
CODE_ERR_COR = 0x30
CODE_SET_SLOT_POWER = 0x50
CODE_VENDOR_0 = 0x7E
CODE_VENDOR_1 = 0x7F


def rid_hash(rid):
    h = 0
    for shift in (0, 3, 6, 9, 12):
        h ^= (rid >> shift) & 7
    return h ^ ((rid >> 15) & 1)


# TLP encoding
def dw0(fmt, typ, length, tc=0, ro=False, ido=False, td=False, ep=False):
    return ((fmt << 29) | (typ << 24) | (tc << 20) | (int(ido) << 18) | (int(td) << 15)
            | (int(ep) << 14) | (int(ro) << 13) | (length & 0x3FF))


def tlp(fmt, typ, length, hdr_rest, payload=0, tc=0, ro=False, ido=False, td=False,
        ep=False, payload_dw=None):
    """Header dwords and payload dwords of one TLP; payload is a dword count or list."""
    words = [dw0(fmt, typ, length, tc, ro, ido, td, ep)] + list(hdr_rest)
    if payload_dw is None:
        payload_dw = [(0xA5000000 + 0x10001 * i) & 0xFFFFFFFF for i in range(payload)]
    words += payload_dw
    if td:
        words.append(0xDEC0DE00)
    return words


def mem_wr(addr, ndw, rid=0x0100, tc=0, **kw):
    if addr >= 1 << 32:
        return tlp(3, 0, ndw, [rid << 16 | 0xFF, addr >> 32, addr & 0xFFFFFFFC], ndw, tc, **kw)
    return tlp(2, 0, ndw, [rid << 16 | 0xFF, addr & 0xFFFFFFFC], ndw, tc, **kw)


def mem_rd(addr, ndw, rid=0x0100, tc=0, **kw):
    if addr >= 1 << 32:
        return tlp(1, 0, ndw, [rid << 16 | 0xFF, addr >> 32, addr & 0xFFFFFFFC], 0, tc, **kw)
    return tlp(0, 0, ndw, [rid << 16 | 0xFF, addr & 0xFFFFFFFC], 0, tc, **kw)


def cpl(requester, ndw, completer=0x0200, tc=0, **kw):
    fmt = 2 if ndw else 0
    return tlp(fmt, 0b01010, ndw, [completer << 16 | (ndw * 4), requester << 16], ndw, tc, **kw)


def cfg(type1, bus, dev, func=0, write=False, **kw):
    fmt = 2 if write else 0
    return tlp(fmt, 0b00101 if type1 else 0b00100, 1,
               [0x0100 << 16 | 0x0F, bus << 24 | dev << 19 | func << 16], 1 if write else 0, **kw)


def io_rd(addr, **kw):
    return tlp(0, 0b00010, 1, [0x0100 << 16 | 0x0F, addr], 0, **kw)


def msg(route, code, target=0, addr=None, ndw=0, rid=0x0100, **kw):
    fmt = 3 if ndw else 1
    if addr is not None:
        dw2, dw3 = addr >> 32, addr & 0xFFFFFFFC
    else:
        dw2, dw3 = target << 16 | 0x1AB4, 0
    return tlp(fmt, 0b10000 | route, ndw, [rid << 16 | code, dw2, dw3], ndw, **kw)


# Configuration
@dataclass
class Bridge:
    bid: int = 0
    pri: int = 0
    sec: int = 0
    sub: int = 0
    mem_base: int = 0xFFF
    mem_limit: int = 0
    pref_base: int = (1 << 44) - 1
    pref_limit: int = 0
    mem_en: bool = True
    bme: bool = True
    mps: int = 1

    def pack(self):
        v = self.bid
        for width, value in ((8, self.pri), (8, self.sec), (8, self.sub), (12, self.mem_base),
                             (12, self.mem_limit), (44, self.pref_base), (44, self.pref_limit),
                             (1, int(self.mem_en)), (1, int(self.bme)), (3, self.mps)):
            v = (v << width) | value
        return v

    def in_window(self, addr):
        mb = addr >> 20
        mem = (addr >> 32) == 0 and self.mem_base <= (mb & 0xFFF) <= self.mem_limit
        pref = self.pref_base <= mb <= self.pref_limit
        return mem or pref

    def in_range(self, bus):
        return self.sec <= bus <= self.sub


BRIDGE_W = 157
CFG_W = 168


@dataclass
class SwitchCfg:
    port: int = 0
    upstream: int = 0
    bridges: list = field(default_factory=lambda: [Bridge() for _ in range(NUM_PORTS)])
    roles: list = field(default_factory=lambda: [ROLE_DOWN] * NUM_PORTS)
    tc_vc: int = 0xF0
    ports_up: int = (1 << NUM_PORTS) - 1

    def pack_bridges(self):
        v = 0
        for p in range(NUM_PORTS):
            v |= self.bridges[p].pack() << (p * BRIDGE_W)
        return v

    def pack_cfg(self):
        role = 0
        for p in range(NUM_PORTS):
            r = ROLE_UP if p == self.upstream else self.roles[p]
            role |= r << (2 * p)
        # role, upstream_port and tc_vc are the low 44 bits; the rest stay zero
        return (role << 12) | (self.upstream << 8) | self.tc_vc

    @property
    def mps_bytes(self):
        return 128 if self.bridges[self.port].mps == 0 else 256


def standard_cfg(port, upstream=0):
    """Upstream port 0 on bus 1, internal bus 2, port d below bus 16*d, 1 GB windows."""
    cfg = SwitchCfg(port=port, upstream=upstream)
    up = cfg.bridges[upstream]
    up.bid = 1 << 8
    up.pri, up.sec, up.sub = 1, 2, 0xFF
    up.mem_base, up.mem_limit = 0x800, 0xBFF
    up.pref_base, up.pref_limit = 0x10000, 0x1FFFF
    for d in range(NUM_PORTS):
        if d == upstream:
            continue
        b = cfg.bridges[d]
        b.bid = (2 << 8) | (d << 3)
        b.pri, b.sec, b.sub = 2, 16 * d, 16 * d + 15 if d < 15 else 0xFE
        b.mem_base = 0x800 + 0x40 * d
        b.mem_limit = b.mem_base + 0x3F
        b.pref_base = 0x10000 + 0x1000 * d
        b.pref_limit = b.pref_base + 0xFFF
    return cfg


# Header decode as the specification states
@dataclass
class Decoded:
    fmt: int
    typ: int
    tc: int
    length: int
    has_data: bool
    cls: int
    data_credits: int
    exp_dwords: int
    hdr_bad: bool
    ro: bool
    ido: bool
    ep: bool
    rid: int
    hdr: int
    allowance: int


def legal(fmt, typ):
    if fmt & 4:
        return False
    if typ == 0:
        return True
    if typ == 1:
        return not fmt & 2
    if typ in (2, 4, 5, 0b01010, 0b01011):
        return not fmt & 1
    if typ in (0b01100, 0b01101, 0b01110):
        return bool(fmt & 2)
    if typ >> 3 == 0b10:
        return bool(fmt & 1)
    return False


def decode(words, cfg):
    w = list(words[:4]) + [0] * max(0, 4 - len(words))
    d0 = w[0]
    fmt, typ = d0 >> 29, (d0 >> 24) & 0x1F
    length = d0 & 0x3FF
    ldw = 1024 if length == 0 else length
    has_data = bool(fmt & 2)
    if typ >> 1 == 0b0101:
        cls = CLS_CPL
    elif typ >> 3 == 0b10 or (typ == 0 and has_data):
        cls = CLS_P
    else:
        cls = CLS_NP
    dcred = (ldw + 3) // 4 if has_data else 0
    td = bool(d0 >> 15 & 1)
    exp = (4 if fmt & 1 else 3) + (ldw if has_data else 0) + int(td)
    mps_dw = cfg.mps_bytes // 4
    is_intx = typ == 0b10100 and (w[1] & 0xF8) == 0x20
    bad = (not legal(fmt, typ) or (typ in (2, 4, 5) and length != 1)
           or (has_data and ldw > mps_dw) or (is_intx and cfg.port == cfg.upstream))
    allowance = 1 if bad else min(9, (dcred + 1) // 2 + 1)
    hdr = w[0] | w[1] << 32 | w[2] << 64 | w[3] << 96
    return Decoded(fmt, typ, (d0 >> 20) & 7, length, has_data, cls, dcred, exp, bad,
                   bool(d0 >> 13 & 1), bool(d0 >> 18 & 1), bool(d0 >> 14 & 1), w[1] >> 16, hdr,
                   allowance)


def route(words, cfg, dec):
    """Action, error, egress, destination mask and rewrite flag of a TLP."""
    w = list(words[:4]) + [0] * max(0, 4 - len(words))
    own, up = cfg.port, cfg.upstream
    br = cfg.bridges
    is_up = own == up
    typ, fmt = dec.typ, dec.fmt
    downs = [d for d in range(NUM_PORTS) if d != up]
    bus, dev, func = w[2] >> 24, (w[2] >> 19) & 0x1F, (w[2] >> 16) & 0x7
    addr = (w[2] << 32 | (w[3] & ~3)) if fmt & 1 else (w[2] & ~3)
    dest, action, mask, rewrite, no_route, fwd = own, ACT_LOCAL, 0, False, False, False
    check_en = False

    def addr_route():
        nonlocal dest, fwd, no_route
        hits = [d for d in downs if br[d].in_window(addr)]
        if is_up:
            if br[up].in_window(addr) and hits:
                fwd, dest = True, hits[0]
            else:
                no_route = True
        elif br[own].in_window(addr):
            no_route = True
        elif [d for d in hits if d != own]:
            fwd, dest = True, [d for d in hits if d != own][0]
        elif br[up].in_window(addr):
            no_route = True
        else:
            fwd, dest = True, up

    def id_route():
        nonlocal dest, fwd, no_route, action
        hits = [d for d in downs if br[d].in_range(bus)]
        if func == 0 and ((bus == br[up].pri and dev == 0) or (bus == br[up].sec and dev < NUM_PORTS and dev != up)):
            action = ACT_LOCAL
        elif bus == br[up].sec:
            no_route = True
        elif not br[up].in_range(bus):
            if is_up:
                no_route = True
            else:
                fwd, dest = True, up
        elif hits:
            fwd, dest = True, hits[0]
        else:
            no_route = True

    is_msg = typ >> 3 == 0b10
    if is_msg:
        r = typ & 7
        code = w[1] & 0xFF
        if r == MR_ADDR:
            addr_route()
        elif r == MR_ID:
            id_route()
        elif r in (MR_TO_ROOT, MR_GATHER):
            if is_up:
                no_route = True
            else:
                fwd, dest = True, up
        elif r == MR_BCAST:
            if is_up:
                mask = cfg.ports_up & ~(1 << up) & ((1 << NUM_PORTS) - 1)
                action = ACT_BCAST if mask else ACT_DROP
            else:
                no_route = True
        elif r == MR_LOCAL:
            if code >> 3 == 0b00100:
                fwd, dest = True, up
            elif code == CODE_VENDOR_1 and cfg.roles[own] != ROLE_ISW:
                action = ACT_DROP
            else:
                action = ACT_LOCAL
        else:
            action = ACT_LOCAL
    elif typ >> 1 == 0b0101:
        id_route()
    elif typ == 4:
        if not is_up:
            no_route = True
    elif typ == 5:
        if not is_up or not br[up].in_range(bus):
            no_route = True
        elif bus == br[up].sec:
            if not (dev < NUM_PORTS and dev != up):
                no_route = True
        else:
            sec_hits = [d for d in downs if br[d].sec == bus]
            hits = [d for d in downs if br[d].in_range(bus)]
            if sec_hits and dev != 0:
                no_route = True
            elif sec_hits:
                fwd, dest, rewrite = True, sec_hits[0], True
            elif hits:
                fwd, dest = True, hits[0]
            else:
                no_route = True
    elif typ == 2:
        no_route = True
    else:
        check_en = True
        addr_route()

    if fwd:
        ing = br[up].mem_en if is_up else br[own].bme
        egr = br[up].bme if dest == up else br[dest].mem_en
        if dest == own or not (cfg.ports_up >> dest & 1) or (check_en and not (ing and egr)):
            no_route = True
        else:
            action = ACT_FWD
    err = ERR_NONE
    if no_route:
        rewrite = False
        mask = 0
        if dec.cls == CLS_NP:
            action, err = ACT_UR, ERR_UR
        elif dec.cls == CLS_CPL:
            action, err = ACT_DROP, ERR_UNEXP_CPL
        else:
            action, err = ACT_DROP, ERR_UR
    elif dec.ep and action != ACT_DROP:
        err = ERR_POISONED
    if action != ACT_BCAST:
        mask = 0
    return action, err, dest if action == ACT_FWD else own, mask, rewrite


def bucket(egress, ingress, ido, rid):
    base = (egress - ingress - 1) % NUM_PORTS
    h = (base + rid_hash(rid)) % GROUP if ido else base
    return ingress * GROUP + h


@dataclass
class Expect:
    """What the unit must deliver for one TLP."""
    name: str
    cells: list
    action: int
    err: int
    egress: int
    mask: int
    vc: int
    cls: int
    ro: bool
    ido: bool
    rid: int
    bucket: int
    dwords: int
    data_credits: int
    hdr: int
    check_data: bool


def frame(words, seg_offset=0):
    """Split a TLP into segments of 16 dwords."""
    return [words[i:i + 16] for i in range(0, len(words), 16)]


def expect_tlp(name, words, cfg, overflow, has_end, segments_sent=None):
    """Expected cells and descriptor of a TLP given its framing.

    segments_sent is the number of segments actually delivered before the TLP was
    closed (None means every segment). has_end is False for a TLP without eop."""
    dec = decode(words, cfg)
    segs = frame(words)
    if segments_sent is not None:
        segs = segs[:segments_sent]
    allow = 1 if (dec.hdr_bad or overflow) else dec.allowance
    cells, dw, normal_end, bad = 0, 0, False, True
    for i, seg in enumerate(segs):
        eop = has_end and i == len(segs) - 1
        seg_cells = 2 if not eop else (1 if len(seg) <= 8 else 2)
        if seg_cells > allow - cells:
            cells += 1
            break
        cells += seg_cells
        dw += len(seg)
        if eop:
            normal_end = True
            bad = dw != dec.exp_dwords
            break
        if cells == allow:
            break
    act, err, egress, mask, rewrite = route(words, cfg, dec)
    if dec.hdr_bad:
        act, err = ACT_DROP, ERR_MALFORMED
    elif overflow:
        act, err = ACT_DROP, ERR_OVERFLOW
    elif bad:
        act, err = ACT_DROP, ERR_MALFORMED
    if act != ACT_FWD:
        egress = cfg.port
    if act != ACT_BCAST:
        mask = 0
    padded = list(words) + [0] * (cells * 8)
    cell_data = []
    for c in range(cells):
        v = 0
        for j in range(8):
            v |= (padded[8 * c + j] & 0xFFFFFFFF) << (32 * j)
        cell_data.append(v)
    if rewrite and cell_data:
        cell_data[0] &= ~(1 << 24)
    dwords = dw if normal_end else cells * 8
    return Expect(name=name, cells=cell_data, action=act, err=err, egress=egress, mask=mask,
                  vc=(cfg.tc_vc >> dec.tc) & 1, cls=dec.cls, ro=dec.ro, ido=dec.ido,
                  rid=dec.rid, bucket=bucket(egress, cfg.port, dec.ido, dec.rid),
                  dwords=dwords, data_credits=dec.data_credits, hdr=dec.hdr,
                  check_data=act != ACT_DROP)


def deassert_intx(rid, pin):
    """Deassert_INTx of one pin as a downstream port sends it after its link goes down."""
    return [dw0(0b001, 0b10100, 0), (rid << 16) | (CODE_ASSERT_INTA + 4 + pin), 0, 0]


def expect_generated(name, words, cfg):
    """A Deassert_INTx made at a link fall: forwarded, or dropped without an error."""
    exp = expect_tlp(name, words, cfg, False, True)
    if exp.action != ACT_FWD:
        exp.action, exp.err, exp.egress = ACT_DROP, ERR_NONE, cfg.port
        exp.bucket = bucket(cfg.port, cfg.port, exp.ido, exp.rid)
        exp.check_data = False
    return exp


def fill_cells(dcred):
    """Cells a TLP with dcred data credits can fill (4-dword header and digest)."""
    return -(-(16 + 16 * dcred + 4) // 32)


def budget_holds(vc, cls):
    """Any set of TLPs within the credits of one type fits the budget's cells."""
    h, d, cells = HDR_LIMIT[vc][cls], DATA_LIMIT[vc][cls], CELL_BUDGET[vc][cls]
    return h + min(d, (d + h) // 2) <= cells

# TLP fields and builders

import struct
from dataclasses import dataclass

from cocotbext.pcie.core.tlp import Tlp, TlpType, TlpAttr, CplStatus
from cocotbext.pcie.core.utils import PcieId

CLS_P, CLS_NP, CLS_CPL = 0, 1, 2
CLASS_NAMES = ("P", "NP", "CPL")

# Message routing subfield
ROUTE_TO_RC, ROUTE_ADDR, ROUTE_ID, ROUTE_BCAST, ROUTE_LOCAL, ROUTE_GATHER = 0, 1, 2, 3, 4, 5

MSG_ASSERT_INTA = 0x20
MSG_DEASSERT_INTA = 0x24
MSG_PM_PME = 0x18
MSG_PME_TURN_OFF = 0x19
MSG_PME_TO_ACK = 0x1B
MSG_ERR_COR = 0x30
MSG_ERR_NONFATAL = 0x31
MSG_ERR_FATAL = 0x33
MSG_VENDOR_0 = 0x7E
MSG_VENDOR_1 = 0x7F


@dataclass
class Header:
    fmt: int
    type: int
    tc: int
    ro: bool
    ido: bool
    ns: bool
    td: bool
    ep: bool
    length: int
    dwords: int
    cls: int
    kind: str
    rid: int = 0
    tag: int = 0
    address: int = 0
    target_id: int = 0
    msg_code: int = 0
    msg_route: int = 0
    cpl_status: int = 0

    @property
    def has_data(self):
        return bool(self.fmt & 2)

    @property
    def data_credits(self):
        return (self.length + 3) // 4 if self.has_data else 0

    @property
    def target_bus(self):
        return self.target_id >> 8

    @property
    def order_id(self):
        # Holds the completer ID for completions, as ID-based ordering wants
        return self.rid


def parse(raw):
    """Decode the header fields that routing and ordering need."""
    dw0, = struct.unpack_from(">L", raw, 0)
    fmt = (dw0 >> 29) & 7
    typ = (dw0 >> 24) & 0x1F
    length = dw0 & 0x3FF
    has_data = bool(fmt & 2)
    if has_data and length == 0:
        length = 1024
    hdr_dw = 4 if fmt & 1 else 3
    td = bool(dw0 & (1 << 15))
    dwords = hdr_dw + (length if has_data else 0) + (1 if td else 0)
    h = Header(fmt=fmt, type=typ, tc=(dw0 >> 20) & 7, ro=bool(dw0 & (1 << 13)),
               ido=bool(dw0 & (1 << 18)), ns=bool(dw0 & (1 << 12)), td=td,
               ep=bool(dw0 & (1 << 14)), length=length, dwords=dwords,
               cls=CLS_NP, kind="unknown")
    if len(raw) < 12:
        return h
    dw1, dw2 = struct.unpack_from(">LL", raw, 4)
    dw3 = struct.unpack_from(">L", raw, 12)[0] if len(raw) >= 16 else 0

    # Classify by type
    if typ == 0x00 or typ == 0x01:
        h.kind = "mem"
        h.cls = CLS_P if has_data and typ == 0 else CLS_NP
        h.rid, h.tag = dw1 >> 16, (dw1 >> 8) & 0xFF
        h.address = (dw2 << 32 | dw3) & ~3 if fmt & 1 else dw2 & ~3
    elif typ == 0x02:
        h.kind, h.cls = "io", CLS_NP
        h.rid, h.tag, h.address = dw1 >> 16, (dw1 >> 8) & 0xFF, dw2 & ~3
    elif typ in (0x04, 0x05):
        h.kind = "cfg0" if typ == 0x04 else "cfg1"
        h.cls = CLS_NP
        h.rid, h.tag = dw1 >> 16, (dw1 >> 8) & 0xFF
        h.target_id, h.address = dw2 >> 16, dw2 & 0xFFC
    elif typ & 0x18 == 0x10:
        h.kind, h.cls = "msg", CLS_P
        h.msg_route = typ & 7
        h.rid, h.tag, h.msg_code = dw1 >> 16, (dw1 >> 8) & 0xFF, dw1 & 0xFF
        h.target_id = dw2 >> 16
        h.address = (dw2 << 32 | dw3)
    elif typ in (0x0A, 0x0B):
        h.kind, h.cls = "cpl", CLS_CPL
        h.target_id = dw1 >> 16
        h.cpl_status = (dw1 >> 13) & 7
        h.rid, h.tag = dw2 >> 16, (dw2 >> 8) & 0xFF
        # Completions are routed by requester ID, kept in target_id for routing
        h.target_id, h.rid = h.rid, dw1 >> 16
    elif typ in (0x0C, 0x0D, 0x0E):
        h.kind, h.cls = "atomic", CLS_NP
        h.rid, h.tag = dw1 >> 16, (dw1 >> 8) & 0xFF
        h.address = (dw2 << 32 | dw3) & ~3 if fmt & 1 else dw2 & ~3
    return h


def completer_of(h):
    """Completer ID of a completion header (parse swaps it into rid)."""
    return h.rid


def _attr(ro, ido, ns=False):
    value = TlpAttr(0)
    if ns:
        value |= TlpAttr.NS
    if ro:
        value |= TlpAttr.RO
    if ido:
        value |= TlpAttr.IDO
    return value


def mem_write(address, data, rid, tag=0, tc=0, ro=False, ido=False, ep=False):
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_WRITE_64 if address >> 32 else TlpType.MEM_WRITE
    tlp.requester_id = PcieId.from_int(rid)
    tlp.tag = tag
    tlp.tc = tc
    tlp.attr = _attr(ro, ido)
    tlp.ep = ep
    tlp.set_addr_be_data(address, bytes(data))
    return bytes(tlp.pack())


def mem_read(address, length, rid, tag=0, tc=0, ro=False, ido=False):
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_READ_64 if address >> 32 else TlpType.MEM_READ
    tlp.requester_id = PcieId.from_int(rid)
    tlp.tag = tag
    tlp.tc = tc
    tlp.attr = _attr(ro, ido)
    tlp.set_addr_be(address, length)
    return bytes(tlp.pack())


def fetch_add(address, operand, rid, tag=0, tc=0):
    """FetchAdd AtomicOp request, with a 4- or 8-byte operand."""
    tlp = Tlp()
    tlp.fmt_type = TlpType.FETCH_ADD_64 if address >> 32 else TlpType.FETCH_ADD
    tlp.requester_id = PcieId.from_int(rid)
    tlp.tag = tag
    tlp.tc = tc
    tlp.set_addr_be_data(address, bytes(operand))
    return bytes(tlp.pack())


def io_read(address, rid, tag=0):
    tlp = Tlp()
    tlp.fmt_type = TlpType.IO_READ
    tlp.requester_id = PcieId.from_int(rid)
    tlp.tag = tag
    tlp.set_addr_be(address, 4)
    return bytes(tlp.pack())


def completion(requester_id, completer_id, tag, data=b"", tc=0, ro=False, ido=False,
               status=CplStatus.SC, byte_count=None, lower_address=0):
    tlp = Tlp()
    tlp.fmt_type = TlpType.CPL_DATA if data else TlpType.CPL
    tlp.requester_id = PcieId.from_int(requester_id)
    tlp.completer_id = PcieId.from_int(completer_id)
    tlp.tag = tag
    tlp.tc = tc
    tlp.attr = _attr(ro, ido)
    tlp.status = status
    if data:
        tlp.set_data(bytes(data))
        tlp.length = len(data) // 4
    tlp.byte_count = len(data) if byte_count is None else byte_count
    tlp.lower_address = lower_address
    return bytes(tlp.pack())


def cfg_request(write, type1, target_id, register, rid, tag=0, data=None, first_be=0xF):
    tlp = Tlp()
    if type1:
        tlp.fmt_type = TlpType.CFG_WRITE_1 if write else TlpType.CFG_READ_1
    else:
        tlp.fmt_type = TlpType.CFG_WRITE_0 if write else TlpType.CFG_READ_0
    tlp.requester_id = PcieId.from_int(rid)
    tlp.completer_id = PcieId.from_int(target_id)
    tlp.tag = tag
    tlp.address = register & 0xFFC
    tlp.length = 1
    tlp.first_be = first_be
    if write:
        tlp.data = bytearray(struct.pack("<L", data or 0))
    return bytes(tlp.pack())


def message(code, route, rid, tag=0, target_id=0, tc=0, data=b"", vendor_id=0,
            extra=0, ro=False, ido=False):
    """Build a message header by hand because the TLP class packs no messages."""
    fmt = 3 if data else 1
    length = len(data) // 4
    dw0 = fmt << 29 | (0x10 | route) << 24 | tc << 20 | length
    if ro:
        dw0 |= 1 << 13
    if ido:
        dw0 |= 1 << 18
    dw1 = rid << 16 | (tag & 0xFF) << 8 | code
    if code in (MSG_VENDOR_0, MSG_VENDOR_1):
        dw2 = target_id << 16 | vendor_id
        dw3 = extra & 0xFFFFFFFF
    else:
        dw2 = (target_id << 16) if route == ROUTE_ID else 0
        dw3 = 0
    return struct.pack(">LLLL", dw0, dw1, dw2, dw3) + bytes(data)


def intx(assert_, pin, rid):
    code = (MSG_ASSERT_INTA if assert_ else MSG_DEASSERT_INTA) + pin
    return message(code, ROUTE_LOCAL, rid)


def type0_rewrite(raw):
    """Return the TLP with its Type 1 configuration type changed to Type 0."""
    dw0, = struct.unpack_from(">L", raw, 0)
    dw0 = (dw0 & ~(0x1F << 24)) | (0x04 << 24)
    return struct.pack(">L", dw0) + raw[4:]


def cells_of(raw):
    return (len(raw) // 4 + 7) // 8


def describe(raw):
    h = parse(raw)
    text = f"{h.kind} {CLASS_NAMES[h.cls]} len={h.length} rid={h.rid:04x} tag={h.tag}"
    if h.kind in ("mem", "io", "atomic"):
        text += f" addr={h.address:#x}"
    elif h.kind in ("cpl", "cfg0", "cfg1"):
        text += f" id={h.target_id:04x}"
    elif h.kind == "msg":
        text += f" code={h.msg_code:#x} route={h.msg_route}"
        if h.msg_code in (MSG_VENDOR_0, MSG_VENDOR_1) and len(raw) >= 16:
            text += f" dw3={int.from_bytes(raw[12:16], 'big'):#x}"
    if h.ro or h.ido:
        text += f" ro={int(h.ro)} ido={int(h.ido)}"
    return text

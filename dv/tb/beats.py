# Beat and segment byte order

SEG_BYTES = 64
SEG_DWORDS = 16
SEG_BITS = 512
SEG_MASK = (1 << SEG_BITS) - 1


def to_segments(raw):
    """Split a TLP into 512-bit segment values, dword n at bits [32n+31:32n]."""
    padded = raw + bytes(-len(raw) % SEG_BYTES)
    segments = []
    for start in range(0, len(padded), SEG_BYTES):
        chunk = padded[start:start + SEG_BYTES]
        reordered = b"".join(chunk[i:i + 4] for i in range(SEG_BYTES - 4, -4, -4))
        segments.append(int.from_bytes(reordered, "big"))
    return segments


def segment_bytes(value):
    """Bytes of one 512-bit segment in TLP order."""
    data = value.to_bytes(SEG_BYTES, "big")
    return b"".join(data[i:i + 4] for i in range(SEG_BYTES - 4, -4, -4))


def last_dword(raw):
    return (len(raw) // 4 - 1) % SEG_DWORDS


class Reassembler:
    """Collects TLPs from transmit beats."""

    def __init__(self, port, log):
        self.port = port
        self.log = log
        self.parts = None
        self.first_cycle = 0
        self.errors = []

    def reset(self):
        self.parts = None

    def beat(self, data, sop, eop, eop_dw, cycle):
        done = []
        for seg in range(2):
            starts = sop >> seg & 1
            ends = eop >> seg & 1
            if starts:
                if self.parts is not None:
                    self.errors.append(f"port {self.port} cycle {cycle}: start inside a TLP")
                self.parts = []
                self.first_cycle = cycle
            if self.parts is None:
                if ends:
                    self.errors.append(f"port {self.port} cycle {cycle}: end without start")
                continue
            self.parts.append(segment_bytes(data >> (SEG_BITS * seg) & SEG_MASK))
            if ends:
                dwords = (len(self.parts) - 1) * SEG_DWORDS + ((eop_dw >> (4 * seg)) & 0xF) + 1
                done.append((b"".join(self.parts)[:dwords * 4], self.first_cycle))
                self.parts = None
        return done

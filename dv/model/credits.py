# Flow-control credit arithmetic

HDR_BITS = 8
DATA_BITS = 12
TYPES = ("ph", "pd", "nph", "npd", "cplh", "cpld")


def field_bits(ctype):
    return HDR_BITS if ctype.endswith("h") else DATA_BITS


def may_send(limit, consumed, needed, bits):
    """Credit-limit test of the base specification, modulo 2**bits."""
    field = 1 << bits
    return ((limit - ((consumed + needed) % field)) % field) <= field // 2


def within_limit(limit, consumed, bits):
    """True when a receiver's count has not run past the advertised limit."""
    field = 1 << bits
    return ((limit - consumed) % field) <= field // 2


def type_names(cls):
    return (("ph", "pd"), ("nph", "npd"), ("cplh", "cpld"))[cls]


class CreditCounter:
    """Consumed credits of one VC and type on the sending side."""

    def __init__(self, ctype):
        self.ctype = ctype
        self.bits = field_bits(ctype)
        self.consumed = 0

    def allows(self, limit, needed):
        return may_send(limit, self.consumed, needed, self.bits)

    def consume(self, needed):
        self.consumed = (self.consumed + needed) % (1 << self.bits)

"""Packed structs of dbp_pkg as seen at the dbp_mq ports."""

LINE_WIDTH = 50
FTQ_IDX_WIDTH = 6
ID_WIDTH = 4
BEAT_WIDTH = 256
COUNT_WIDTH = 5
LINE_MASK = (1 << LINE_WIDTH) - 1


class Struct:
    """A packed struct, first field in the most significant bits."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            value = int(values.get(name, 0))
            if value < 0 or value >> width:
                raise ValueError(f"{self.name}.{name} = {value} does not fit {width} bits")
            word = (word << width) | value
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


PF_LINE = Struct("pf_line_t", [("valid", 1), ("idx", FTQ_IDX_WIDTH), ("pline", LINE_WIDTH)])
RELEASE = Struct("ftq_release_t", [("valid", 1), ("first", FTQ_IDX_WIDTH), ("count", 7)])
L2_REQ = Struct("l2_req_t", [("pline", LINE_WIDTH), ("id", ID_WIDTH), ("prefetch", 1)])
L2_FILL = Struct(
    "l2_fill_t", [("id", ID_WIDTH), ("data", BEAT_WIDTH), ("last", 1), ("error", 1)]
)
REFILL = Struct(
    "refill_t",
    [
        ("pline", LINE_WIDTH),
        ("beat", 1),
        ("data", BEAT_WIDTH),
        ("last", 1),
        ("error", 1),
        ("demand", 1),
    ],
)
EVENTS = Struct(
    "mq_events_t",
    [
        ("pf_issued", 1),
        ("pf_flushed", COUNT_WIDTH),
        ("demand_miss", 1),
        ("demand_late", 1),
        ("fill_error", 1),
        ("stale_drop", 1),
        ("fill_protocol_error", 1),
    ],
)
FILL_ERR = Struct("fill_err_t", [("valid", 1), ("id", ID_WIDTH)])


def check_widths(dut):
    """Fail early when a port no longer has the width of its struct."""
    ports = (
        ("pf_mq_line_i", PF_LINE),
        ("ftq_mq_release_i", RELEASE),
        ("bpu_l2_req_o", L2_REQ),
        ("l2_bpu_fill_i", L2_FILL),
        ("bpu_ic_refill_o", REFILL),
        ("mq_reg_events_o", EVENTS),
        ("mq_reg_err_o", FILL_ERR),
    )
    for port, struct in ports:
        width = len(getattr(dut, port))
        if width != struct.width:
            raise AssertionError(f"{port} is {width} bits, {struct.name} is {struct.width}")

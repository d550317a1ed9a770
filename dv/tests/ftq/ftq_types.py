"""Packed structs of dbp_pkg as seen at the dbp_ftq ports."""

PC_WIDTH = 38
OFFSET_WIDTH = 4
IDX_WIDTH = 6
KIND_WIDTH = 3
DEPTH = 64
IDX_MASK = DEPTH - 1
PTR_MASK = 2 * DEPTH - 1
LAST_OFFSET = 15

# Control-flow kinds
CFI_NONE = 0
CFI_COND = 1
CFI_JUMP = 2
CFI_IJUMP = 3
CFI_CALL = 4
CFI_RET = 5
CFI_POP_PUSH = 6
CFI_ICALL = 7
CFI_KINDS = (CFI_COND, CFI_JUMP, CFI_IJUMP, CFI_CALL, CFI_RET, CFI_POP_PUSH)
TAKEN_KINDS = CFI_KINDS + (CFI_ICALL,)
KIND_NAMES = {
    CFI_NONE: "none",
    CFI_COND: "cond",
    CFI_JUMP: "jump",
    CFI_IJUMP: "ijump",
    CFI_CALL: "call",
    CFI_RET: "ret",
    CFI_POP_PUSH: "poppush",
    CFI_ICALL: "icall",
}

# Error reports, one for each port
ERR_REDIRECT = "redirect"
ERR_COMMIT = "commit"
ERR_PORTS = (ERR_REDIRECT, ERR_COMMIT)


class Struct:
    """A packed struct, first field in the most significant bits."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for field, width in self.fields:
            value = values.get(field, 0)
            if value < 0 or value >> width:
                raise ValueError(f"{self.name}.{field} = {value} does not fit {width} bits")
            word = (word << width) | value
        return word

    def unpack(self, word):
        values = {}
        for field, width in reversed(self.fields):
            values[field] = word & ((1 << width) - 1)
            word >>= width
        return values

    def bits(self, name):
        """Most and least significant bit of a field."""
        low = 0
        for field, width in reversed(self.fields):
            if field == name:
                return low + width - 1, low
            low += width
        raise KeyError(f"{self.name} has no field {name}")


HIST_BITS = Struct("hist_bits_t", [("count", 2), ("bits", 2)])

BLOCK_PRED = Struct(
    "block_pred_t",
    [
        ("next_pc", PC_WIDTH),
        ("end_offset", OFFSET_WIDTH),
        ("taken", 1),
        ("kind", KIND_WIDTH),
        ("rvc", 1),
        ("hist", HIST_BITS.width),
    ],
)

FETCH_REQ = Struct(
    "fetch_req_t",
    [
        ("idx", IDX_WIDTH),
        ("start_pc", PC_WIDTH),
        ("end_offset", OFFSET_WIDTH),
        ("taken", 1),
        ("kind", KIND_WIDTH),
        ("rvc", 1),
        ("next_pc", PC_WIDTH),
    ],
)

REDIRECT = Struct(
    "redirect_t",
    [
        ("idx", IDX_WIDTH),
        ("offset", OFFSET_WIDTH),
        ("kind", KIND_WIDTH),
        ("taken", 1),
        ("rvc", 1),
        ("replay", 1),
        ("empty", 1),
        ("target", PC_WIDTH),
    ],
)

CFI = Struct(
    "cfi_t",
    [("valid", 1), ("offset", OFFSET_WIDTH), ("kind", KIND_WIDTH), ("rvc", 1), ("target", PC_WIDTH)],
)

COMMIT = Struct("commit_t", [("idx", IDX_WIDTH), ("cond_mask", 16), ("taken_cfi", CFI.width)])

BTB_SLOT_WIDTH = 1 + OFFSET_WIDTH + KIND_WIDTH + 1 + PC_WIDTH + 2

# Fields of ftq_meta_t up to the bimodal row; later predictors append their own
META_BASE_WIDTH = PC_WIDTH + 2 * BTB_SLOT_WIDTH + 32

FINAL_PRED = Struct(
    "final_pred_t",
    [
        ("start_pc", PC_WIDTH),
        ("pred", BLOCK_PRED.width),
        ("slot_valid", 2),
        ("slot_offset", 2 * OFFSET_WIDTH),
        ("slot_kind", 2 * KIND_WIDTH),
        ("slot_taken", 2),
    ],
)

PRED_S1 = Struct(
    "pred_s1_t",
    [("valid", 1), ("idx", IDX_WIDTH), ("start_pc", PC_WIDTH), ("pred", BLOCK_PRED.width)],
)

PRED_S2 = Struct(
    "pred_s2_t",
    [("valid", 1), ("idx", IDX_WIDTH), ("mismatch", 1), ("pred", BLOCK_PRED.width), ("end_wide", 1)],
)


class MetaLayout:
    """Structs that carry the training meta, whose width follows dbp_pkg."""

    def __init__(self, meta_width):
        if meta_width < META_BASE_WIDTH:
            raise AssertionError(f"ftq_meta_t of {meta_width} bits is narrower than {META_BASE_WIDTH}")
        self.meta_width = meta_width
        self.pred_s3 = Struct(
            "pred_s3_t",
            [("valid", 1), ("idx", IDX_WIDTH), ("final_pred", FINAL_PRED.width), ("meta", meta_width)],
        )
        self.update = Struct(
            "update_t",
            [
                ("valid", 1),
                ("train", 1),
                ("idx", IDX_WIDTH),
                ("cond_mask", 16),
                ("taken_cfi", CFI.width),
                ("end_offset", OFFSET_WIDTH),
                ("meta", meta_width),
            ],
        )

    def meta(self, rng, start_pc):
        """A random training meta with the block's start PC in its first field."""
        rest = self.meta_width - PC_WIDTH
        return (start_pc << rest) | rng.getrandbits(rest)

    @staticmethod
    def from_port_widths(update_width, pred_s3_width):
        meta_width = update_width - (2 + IDX_WIDTH + 16 + CFI.width + OFFSET_WIDTH)
        if pred_s3_width - (1 + IDX_WIDTH + FINAL_PRED.width) != meta_width:
            raise AssertionError(
                f"update_t ({update_width} bits) and pred_s3_t ({pred_s3_width} bits) "
                "disagree on the meta width"
            )
        return MetaLayout(meta_width)


RESTART = Struct("restart_t", [("valid", 1), ("target", PC_WIDTH)])

ERR_REPORT = Struct("err_report_t", [("valid", 1), ("idx", IDX_WIDTH)])

ERR_EVENT = Struct("err_event_t", [(port, ERR_REPORT.width) for port in ERR_PORTS])


def unpack_errors(word):
    """Reports of err_event_t by port, each (valid, idx)."""
    fields = ERR_EVENT.unpack(word)
    reports = {}
    for port in ERR_PORTS:
        report = ERR_REPORT.unpack(fields[port])
        reports[port] = (report["valid"], report["idx"])
    return reports


EXPECTED_WIDTHS = {
    "fetch_req_t": 91,
    "redirect_t": 55,
    "commit_t": 69,
}

FETCH_REQ_BITS = {
    "idx": (90, 85),
    "start_pc": (84, 47),
    "end_offset": (46, 43),
    "taken": (42, 42),
    "kind": (41, 39),
    "rvc": (38, 38),
    "next_pc": (37, 0),
}


def check_widths():
    """Compare the struct widths and the request's field positions with the interface specification."""
    for struct in (FETCH_REQ, REDIRECT, COMMIT):
        expected = EXPECTED_WIDTHS[struct.name]
        if struct.width != expected:
            raise AssertionError(f"{struct.name} is {struct.width} bits, specification says {expected}")
    for name, expected in FETCH_REQ_BITS.items():
        if FETCH_REQ.bits(name) != expected:
            raise AssertionError(
                f"fetch_req_t.{name} at {FETCH_REQ.bits(name)}, specification says {expected}"
            )


def check_port_widths(dut):
    """Compare the queue's struct ports with the structs that the bench packs."""
    ports = (
        ("bpu_ifu_req_o", FETCH_REQ),
        ("exu_bpu_redirect_i", REDIRECT),
        ("rob_bpu_commit_i", COMMIT),
        ("pred_ftq_s1_i", PRED_S1),
        ("pred_ftq_s2_i", PRED_S2),
        ("ftq_pred_restart_o", RESTART),
        ("ftq_err_o", ERR_EVENT),
    )
    for port, struct in ports:
        width = len(getattr(dut, port))
        if width != struct.width:
            raise AssertionError(f"{port} is {width} bits, {struct.name} is {struct.width}")


def chunk_of(pc):
    return pc >> OFFSET_WIDTH


def offset_of(pc):
    return pc & LAST_OFFSET


def next_chunk_pc(pc):
    return ((chunk_of(pc) + 1) << OFFSET_WIDTH) & ((1 << PC_WIDTH) - 1)


def ptr_distance(ptr, base):
    """Entries from base up to ptr in queue order."""
    return (ptr - base) & PTR_MASK


def idx_distance(idx, base_ptr):
    """Position of entry idx counted from the entry at base_ptr."""
    return (idx - base_ptr) & IDX_MASK

# Enables, commands and counters of the register unit

from dataclasses import dataclass

NUM_CFI_KINDS = 8

# Register offsets
ID_ADDR = 0x000
CTRL_ADDR = 0x004
CMD_ADDR = 0x008
STATUS_ADDR = 0x00C
ERR_ADDR = 0x010

ID_VALUE = 0x44420102

# CTRL fields
CTRL_UBTB_EN = 1 << 0
CTRL_TAGE_EN = 1 << 1
CTRL_LOOP_EN = 1 << 2
CTRL_RAS_EN = 1 << 3
CTRL_ITP_EN = 1 << 4
CTRL_PF_EN = 1 << 5
CTRL_FREEZE = 1 << 8
CTRL_ENABLES = CTRL_UBTB_EN | CTRL_TAGE_EN | CTRL_LOOP_EN | CTRL_RAS_EN | CTRL_ITP_EN
CTRL_RESET = CTRL_ENABLES | CTRL_PF_EN

# CMD fields
CMD_FLUSH = 1 << 0
CMD_CLEAR = 1 << 1

PARTS = ("ubtb", "tage", "loop", "ras", "itp")


@dataclass(frozen=True)
class Enables:
    """The five enables of one block, as ctrl_en_t holds them."""

    ubtb: bool = True
    tage: bool = True
    loop: bool = True
    ras: bool = True
    itp: bool = True

    @classmethod
    def from_ctrl(cls, value):
        return cls(
            bool(value & CTRL_UBTB_EN),
            bool(value & CTRL_TAGE_EN),
            bool(value & CTRL_LOOP_EN),
            bool(value & CTRL_RAS_EN),
            bool(value & CTRL_ITP_EN),
        )

    def ctrl(self):
        return (
            int(self.ubtb) * CTRL_UBTB_EN
            | int(self.tage) * CTRL_TAGE_EN
            | int(self.loop) * CTRL_LOOP_EN
            | int(self.ras) * CTRL_RAS_EN
            | int(self.itp) * CTRL_ITP_EN
        )

    def off(self):
        """Names of the parts turned off."""
        return tuple(part for part in PARTS if not getattr(self, part))


ALL_ENABLED = Enables()

# Counters by number n of CNT_LO[n]. Kind 7 follows the release 1.0 counters,
# whose addresses stay.
RELEASE_1_0_KINDS = 7

# Counters of the prefetch scan and the miss queue, 24 to 33
PF_COUNTERS = (
    "PF_PROBES",
    "PF_PRESENT",
    "PF_NO_XLATE",
    "PF_ISSUED",
    "PF_FLUSHED",
    "DEMAND_MISSES",
    "DEMAND_LATE",
    "FILL_ERRORS",
    "STALE_DROPS",
    "FILL_PROTOCOL_ERRORS",
)

COUNTER_NAMES = (
    ("BLOCKS",)
    + ("OVERRIDES",)
    + tuple(f"REDIRECTS{kind}" for kind in range(RELEASE_1_0_KINDS))
    + (
        "COMMITS",
        "BTB_ALLOCS",
        "TAGE_ALLOCS",
        "TAGE_ALLOC_FAILS",
        "USEFUL_RESETS",
        "LOOP_OVERRIDES",
        "LOOP_ALLOCS",
        "RAS_UNDERFLOWS",
        "REDIRECT_ERRORS",
        "COMMIT_ERRORS",
    )
    + tuple(f"REDIRECTS{kind}" for kind in range(RELEASE_1_0_KINDS, NUM_CFI_KINDS))
    + (
        "ITP_PROVIDED",
        "ITP_ALLOCS",
        "ITP_ALLOC_FAILS",
        "ITP_USEFUL_RESETS",
    )
    + PF_COUNTERS
)

COUNTER_MASK = (1 << 64) - 1

# Fields of events_t, most significant first, with their widths
EVENT_FIELDS = (
    ("block", 1),
    ("guess_override", 1),
    ("redirect", NUM_CFI_KINDS),
    ("commit", 1),
    ("btb_alloc", 1),
    ("tage_alloc", 2),
    ("tage_alloc_fail", 2),
    ("tage_useful_reset", 1),
    ("loop_override", 2),
    ("loop_alloc", 2),
    ("ras_underflow", 1),
    ("itp_provided", 1),
    ("itp_alloc", 1),
    ("itp_alloc_fail", 1),
    ("itp_useful_reset", 1),
    ("pf_probe", 1),
    ("pf_present", 1),
    ("pf_no_xlate", 1),
    ("mq_pf_issued", 1),
    ("mq_pf_flushed", 5),
    ("mq_demand_miss", 1),
    ("mq_demand_late", 1),
    ("mq_fill_error", 1),
    ("mq_stale_drop", 1),
    ("mq_fill_protocol_error", 1),
)

EVENT_WIDTH = sum(width for _, width in EVENT_FIELDS)


def event_names():
    """Event names in events_t order, the redirect vector split by kind."""
    names = []
    for name, _ in EVENT_FIELDS:
        if name == "redirect":
            names += [f"redirect_{kind}" for kind in range(NUM_CFI_KINDS)]
        else:
            names.append(name)
    return tuple(names)


EVENT_NAMES = event_names()

# Counter fed by each event, and the two error counters fed by trace.err
EVENT_COUNTERS = {
    "block": "BLOCKS",
    "guess_override": "OVERRIDES",
    **{f"redirect_{kind}": f"REDIRECTS{kind}" for kind in range(NUM_CFI_KINDS)},
    "commit": "COMMITS",
    "btb_alloc": "BTB_ALLOCS",
    "tage_alloc": "TAGE_ALLOCS",
    "tage_alloc_fail": "TAGE_ALLOC_FAILS",
    "tage_useful_reset": "USEFUL_RESETS",
    "loop_override": "LOOP_OVERRIDES",
    "loop_alloc": "LOOP_ALLOCS",
    "ras_underflow": "RAS_UNDERFLOWS",
    "itp_provided": "ITP_PROVIDED",
    "itp_alloc": "ITP_ALLOCS",
    "itp_alloc_fail": "ITP_ALLOC_FAILS",
    "itp_useful_reset": "ITP_USEFUL_RESETS",
    "pf_probe": "PF_PROBES",
    "pf_present": "PF_PRESENT",
    "pf_no_xlate": "PF_NO_XLATE",
    "mq_pf_issued": "PF_ISSUED",
    "mq_pf_flushed": "PF_FLUSHED",
    "mq_demand_miss": "DEMAND_MISSES",
    "mq_demand_late": "DEMAND_LATE",
    "mq_fill_error": "FILL_ERRORS",
    "mq_stale_drop": "STALE_DROPS",
    "mq_fill_protocol_error": "FILL_PROTOCOL_ERRORS",
}
ERROR_COUNTERS = {"redirect_error": "REDIRECT_ERRORS", "commit_error": "COMMIT_ERRORS"}


def decode_events(value):
    """Counts of one events_t value, by event name."""
    counts = {}
    shift = EVENT_WIDTH
    for name, width in EVENT_FIELDS:
        shift -= width
        field_value = (value >> shift) & ((1 << width) - 1)
        if name == "redirect":
            for kind in range(width):
                counts[f"redirect_{kind}"] = (field_value >> kind) & 1
        else:
            counts[name] = field_value
    return counts

# Enables, commands and counters of the register unit

from dataclasses import dataclass

NUM_CFI_KINDS = 7

# Register offsets
ID_ADDR = 0x000
CTRL_ADDR = 0x004
CMD_ADDR = 0x008
STATUS_ADDR = 0x00C
ERR_ADDR = 0x010

ID_VALUE = 0x44420100

# CTRL fields
CTRL_UBTB_EN = 1 << 0
CTRL_TAGE_EN = 1 << 1
CTRL_LOOP_EN = 1 << 2
CTRL_RAS_EN = 1 << 3
CTRL_FREEZE = 1 << 8
CTRL_ENABLES = CTRL_UBTB_EN | CTRL_TAGE_EN | CTRL_LOOP_EN | CTRL_RAS_EN
CTRL_RESET = CTRL_ENABLES

# CMD fields
CMD_FLUSH = 1 << 0
CMD_CLEAR = 1 << 1

PARTS = ("ubtb", "tage", "loop", "ras")


@dataclass(frozen=True)
class Enables:
    """The four enables of one block, as ctrl_en_t holds them."""

    ubtb: bool = True
    tage: bool = True
    loop: bool = True
    ras: bool = True

    @classmethod
    def from_ctrl(cls, value):
        return cls(
            bool(value & CTRL_UBTB_EN),
            bool(value & CTRL_TAGE_EN),
            bool(value & CTRL_LOOP_EN),
            bool(value & CTRL_RAS_EN),
        )

    def ctrl(self):
        return (
            int(self.ubtb) * CTRL_UBTB_EN
            | int(self.tage) * CTRL_TAGE_EN
            | int(self.loop) * CTRL_LOOP_EN
            | int(self.ras) * CTRL_RAS_EN
        )

    def off(self):
        """Names of the parts turned off."""
        return tuple(part for part in PARTS if not getattr(self, part))


ALL_ENABLED = Enables()

# Counters by number n of CNT_LO[n]
COUNTER_NAMES = (
    ("BLOCKS",)
    + ("OVERRIDES",)
    + tuple(f"REDIRECTS{kind}" for kind in range(NUM_CFI_KINDS))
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
)

EVENT_WIDTH = sum(width for _, width in EVENT_FIELDS)


def event_names():
    """Event names in counter order, the redirect vector split by kind."""
    names = []
    for name, _ in EVENT_FIELDS:
        if name == "redirect":
            names += [f"redirect_{kind}" for kind in range(NUM_CFI_KINDS)]
        else:
            names.append(name)
    return tuple(names)


EVENT_NAMES = event_names()

# Counter fed by each event, and the two error counters fed by trace.err
EVENT_COUNTERS = dict(zip(EVENT_NAMES, COUNTER_NAMES[: len(EVENT_NAMES)]))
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

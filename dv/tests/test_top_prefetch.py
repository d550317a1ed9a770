# Prefetch scan and miss queue at the top level

import pytest

from test_top import case_name, run_case, top_build  # noqa: F401

# The L2 breaks its own rules on purpose there, so its bound assertions are off
PROTOCOL_FAULTS = ["+dbp_l2_protocol_errors"]
PROTOCOL_TESTS = ("protocol_errors", "protocol_unasked")

# Test, program, cycles (the limit of each steered phase), seed, cover points the run must hit
CASES = [
    ("random_traffic", "random:51", 12000, 1101, []),
    ("random_traffic", "straddle", 12000, 1102, []),
    ("demand_meets_prefetch", "random:52", 6000, 1103, []),
    ("probe_races_install", "random:53", 20000, 1104, []),
    ("invalidation", "random:54", 6000, 1105, []),
    ("pointers", "random:55", 8000, 1106, []),
    ("full_queue", "random:56", 4000, 1107, []),
    ("fill_errors", "random:57", 6000, 1108, []),
    ("protocol_errors", "random:58", 6000, 1109, []),
    ("reset_traffic", "random:59", 4000, 1110, []),
    ("pf_enable", "random:60", 4000, 1111, []),
    ("backpressure", "random:61", 10000, 1112, []),
    ("review_p1", "random:62", 8000, 1113, []),
    ("review_p2", "random:63", 8000, 1114, []),
    ("review_p3", "random:64", 12000, 1115, []),
    ("review_p4", "random:65", 4000, 1116, []),
    ("review_p5", "random:66", 6000, 1117, []),
    ("murphi_stale_merge", "random:67", 12000, 1118, []),
    ("murphi_reissue_error", "random:68", 12000, 1119, []),
    ("murphi_miss_withdrawn", "random:69", 12000, 1120, []),
    ("line_cross", "line_cross", 6000, 1121, []),
    ("no_translation", "random:70", 8000, 1122, []),
    ("protocol_unasked", "random:71", 6000, 1123, []),
    ("mixed_traffic", "random:72", 3000, 1124, []),
]


@pytest.mark.parametrize(
    "case", CASES, ids=[case_name(test, program, seed) for test, program, _, seed, _ in CASES]
)
def test_top_prefetch(top_build, case):  # noqa: F811
    test, program, cycles, seed, cover = case
    plusargs = PROTOCOL_FAULTS if test in PROTOCOL_TESTS else []
    run_case(top_build, "top_prefetch", test, program, cycles, seed, plusargs=plusargs, cover=cover)

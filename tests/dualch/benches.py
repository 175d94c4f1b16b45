"""Unit benches of overseer_dualch on its flat top at PAIRS = 2 (the default, given
without an override), 1 and 4, each on its own fixed seed, with the block's checkers
bound. Benches with the same parameters share one build."""

DUALCH_LISTS = ["rtl/dualch/dualch.f", "rtl/dualch/check.f"]


def bench(name, seed, pairs=None, tests=None):
    entry = dict(name=name, toplevel="overseer_dualch", test_module="test_dualch",
                 file_lists=DUALCH_LISTS, parameters={} if pairs is None else {"PAIRS": pairs},
                 seed=seed, timeout_s=300)
    if tests:
        entry["tests"] = tests
    return entry


BENCHES = [bench("dualch_p2", 7101), bench("dualch_p1", 7102, pairs=1),
           bench("dualch_p4", 7104, pairs=4)]

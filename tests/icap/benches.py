"""Unit benches of overseer_icap on its flat top at CHANNELS = 4 (the default), 1 and 8,
each on its own fixed seed, with the block's checkers bound: the release 1.0 tests
(test_icap) and the event FIFO and 32-bit timebase (test_icap_fifo), at the default
EVENT_DEPTH 16 and at the smallest, 2 (with CHANNELS 8, so that one clock's events
overfill it). Benches with the same parameters share one build."""

ICAP_LISTS = ["rtl/icap/icap.f", "rtl/icap/check.f"]


def bench(name, module, channels, seed, depth=None):
    parameters = {"CHANNELS": channels}
    if depth is not None:
        parameters["EVENT_DEPTH"] = depth
    return dict(name=name, toplevel="overseer_icap", test_module=module,
                file_lists=ICAP_LISTS, parameters=parameters, seed=seed, timeout_s=300)


BENCHES = [bench(f"icap_c{channels}", "test_icap", channels, seed)
           for channels, seed in ((4, 6501), (1, 6502), (8, 6503))] + [
    bench(f"icap_fifo_c{channels}", "test_icap_fifo", channels, seed)
    for channels, seed in ((4, 6511), (1, 6512), (8, 6513))] + [
    bench("icap_c8_d2", "test_icap", 8, 6514, depth=2),
    bench("icap_fifo_c8_d2", "test_icap_fifo", 8, 6516, depth=2),
]

"""The debounce rule that the Dual-channel safety input monitor and the Debounced input
capture chapters both give (their Debounce tables): with s the synchronized input, L the
filtered level, K the tick count and D = DEBOUNCE, one edge from the values in the clock
that the edge ends."""


def debounce_edge(sample, level, count, enable, debounce, tick):
    """(L, K, accepted) after the edge: ENABLE = 0 follows s; s = L clears K; s /= L is
    accepted at once with D = 0, else at a tick clock with K + 1 >= D; otherwise K counts
    tick clocks."""
    if not enable:
        return sample, 0, False
    if sample == level:
        return level, 0, False
    if debounce == 0 or (tick and count + 1 >= debounce):
        return sample, 0, True
    return level, count + 1 if tick else count, False

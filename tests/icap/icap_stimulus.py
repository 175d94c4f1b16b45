"""Pin stimulus for the overseer_icap benches: bounce bursts and their merge into
segments of one pins vector."""


def bounce_runs(rng, level, debounce, prescale, settle):
    """Pin runs (level, clocks) of one burst: every run away from `level` short enough
    to be rejected whatever the prescaler phase, then `settle` held long enough to be
    accepted."""
    limit = (debounce - 1) * (prescale + 1)
    runs = []
    for _ in range(rng.randrange(2, 10)):
        runs.append((level ^ 1, rng.randrange(1, limit + 1)))
        runs.append((level, rng.randrange(1, 2 * limit + 2)))
    runs.append((settle, debounce * (prescale + 1) + rng.randrange(4, 12)))
    return runs


def merge_runs(per_channel):
    """Per-channel run lists to segments (pins vector, clocks); shorter lists are held
    at their last level."""
    timelines = []
    for runs in per_channel:
        levels = []
        for level, clocks in runs:
            levels.extend([level] * clocks)
        timelines.append(levels)
    total = max(len(levels) for levels in timelines)
    segments = []
    for clock in range(total):
        vector = 0
        for channel, levels in enumerate(timelines):
            vector |= levels[min(clock, len(levels) - 1)] << channel
        if segments and segments[-1][0] == vector:
            segments[-1][1] += 1
        else:
            segments.append([vector, 1])
    return segments

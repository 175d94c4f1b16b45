"""Pin stimulus for the overseer_dualch benches: contact bounce bursts and their merge
into segments of the pins."""


def bounce_runs(rng, level, debounce, prescale, settle, hold_extra=(4, 12)):
    """Pin runs (level, clocks) of one burst that starts at `level`: every run away
    from `level` short enough to be rejected at any prescaler phase ((D - 1) x (P + 1)
    clocks at most), then `settle` held long enough to be accepted."""
    limit = max((debounce - 1) * (prescale + 1), 1)
    runs = []
    for _ in range(rng.randrange(2, 8)):
        runs.append((level ^ 1, rng.randrange(1, limit + 1)))
        runs.append((level, rng.randrange(1, limit + 1)))
    runs.append((settle, debounce * (prescale + 1) + rng.randrange(*hold_extra)))
    return runs


def merge_runs(per_line):
    """Per-line run lists to segments [(line levels as a list, clocks)]; shorter lists are
    held at their last level."""
    timelines = []
    for runs in per_line:
        levels = []
        for level, clocks in runs:
            levels.extend([level] * clocks)
        timelines.append(levels)
    total = max(len(levels) for levels in timelines)
    segments = []
    for clock in range(total):
        levels = tuple(line[min(clock, len(line) - 1)] for line in timelines)
        if segments and segments[-1][0] == levels:
            segments[-1][1] += 1
        else:
            segments.append([levels, 1])
    return segments


def ticks_in_run(first_clock, length, next_tick, period):
    """Tick clocks among clocks first_clock .. first_clock + length - 1, when the next
    tick clock at or after first_clock is next_tick and ticks come every `period`."""
    if length <= 0:
        return 0
    last = first_clock + length - 1
    if next_tick > last:
        return 0
    return (last - next_tick) // period + 1

"""Unit benches of lockstep_cmp on its flat top at several parameter sets, each on its own
fixed seed: the default, the pair's five groups, one 1-bit group, and group widths drawn
once from fixed seeds (the widest set reaches 8 groups and DELAY 15). Benches of the pair
overseer_seq_lockstep in its harness: without faults at DELAY 2, with planted faults at
DELAY 3; the sequencer's top-level command tests (tests/top/test_commands, in the pair's
environment PairCommandEnv) and interrupt-driven programs on the pair at DELAY 2."""

import random

from model.lockstep_model import PAIR_WIDTHS, pack_widths

CMP_LISTS = ["rtl/lockstep/lockstep.f", "rtl/lockstep/check.f"]
PAIR_LISTS = ["rtl/lockstep/seq_lockstep.f", "rtl/lockstep/seq_check.f"]
FORCEABLE = "tests/lockstep/lockstep_bench.vlt"


def random_widths(seed, groups, widest):
    rng = random.Random(seed)
    return [rng.randint(1, widest) for _ in range(groups)]


def cmp_bench(name, widths, delay, seed):
    return dict(
        name=name, toplevel="lockstep_cmp", test_module="test_lockstep_cmp",
        file_lists=CMP_LISTS, sources=[FORCEABLE],
        parameters={"GROUPS": len(widths), "DELAY": delay,
                    "GROUP_WIDTHS": f"64'h{pack_widths(widths):016x}"},
        environment={"LOCKSTEP_WIDTHS": ",".join(str(width) for width in widths),
                     "LOCKSTEP_DELAY": str(delay)},
        seed=seed, timeout_s=300)


# The pair's own checker without the copies' (for benches that plant faults in a copy).
PAIR_CHECKER = ["rtl/lockstep/check/overseer_seq_lockstep_checker.sv",
                "rtl/lockstep/check/seq_lockstep_binds.sv"]


def pair_bench(name, test_module, seed, delay, copy_checkers=True, baud_div=4,
               environment=None):
    """The pair in its harness at a small BAUD_DIV, so that frames take little time."""
    if copy_checkers:
        lists, checker = PAIR_LISTS, []
    else:
        lists, checker = ["rtl/lockstep/seq_lockstep.f", "rtl/lockstep/check.f"], PAIR_CHECKER
    return dict(
        name=name, toplevel="tb_overseer_seq_lockstep", test_module=test_module,
        file_lists=lists,
        sources=[FORCEABLE] + checker + ["tests/lockstep/tb_overseer_seq_lockstep.sv"],
        parameters={"RAM_BANKS": 2, "BAUD_DIV": baud_div, "DELAY": delay, "ROM_SYNC_READ": 0},
        environment={"TOP_RAM_BANKS": "2", "TOP_BAUD_DIV": str(baud_div),
                     "LOCKSTEP_DELAY": str(delay), **(environment or {})},
        seed=seed, timeout_s=600)


BENCHES = [
    cmp_bench("lockstep_cmp_default", [8, 8, 8, 8], 2, 7101),
    cmp_bench("lockstep_cmp_pair_groups", list(PAIR_WIDTHS), 2, 7102),
    cmp_bench("lockstep_cmp_one_bit", [1], 3, 7103),
    cmp_bench("lockstep_cmp_random_a", random_widths(7104, 5, 40), 1, 7104),
    cmp_bench("lockstep_cmp_random_b", random_widths(7105, 7, 60) + [255], 15, 7105),
    pair_bench("lockstep_pair", "test_pair", 7201, delay=2),
    # Also runs the fault-free tests, without the copies' checkers.
    pair_bench("lockstep_pair_faults", "test_pair_faults,test_pair", 7202, delay=3,
               copy_checkers=False),
    # The whole top_commands module (test_halt_latency included) at top_commands' BAUD_DIV.
    pair_bench("lockstep_pair_commands", "top.test_commands", 7203, delay=2,
               environment={"TOP_ENV": "lockstep.pair_env:PairCommandEnv"}),
    pair_bench("lockstep_pair_irq", "test_pair_irq", 7204, delay=2),
]

"""Review probes of the release additions, at the top level through the protocol: each test
names the clause of the specification it checks. Built like the release benches."""

import importlib.util
from pathlib import Path

_spec = importlib.util.spec_from_file_location(
    "release_benches", Path(__file__).resolve().parents[1] / "release" / "benches.py")
_release = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(_release)

BENCHES = [
    # BAUD_DIV 5: short frames, and frame ends meet every core phase.
    _release.release_bench("review_probes", "test_review_probes", 2, 5, 6901),
]

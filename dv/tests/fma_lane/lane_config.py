"""Settings the runner passes to the lane tests through the environment."""

import json
import os
import pathlib

HERE = pathlib.Path(__file__).resolve().parent

# Element triples per format in the random test (the runner sets 100,000 for CI).
RANDOM_TRIPLES = int(os.environ.get("LANE_RANDOM_TRIPLES", "2000"))
# Directed case tables.
CASES_DIR = pathlib.Path(os.environ.get("LANE_CASES_DIR", HERE.parent / "cases" / "fma_lane"))
# Where each test writes its per-format counts for the runner's summary.
SUMMARY_DIR = pathlib.Path(os.environ.get("LANE_SUMMARY_DIR", "."))

# Named seeds of the random stream: one per format generator and one for the
# operation, bubble and format mix. Changing one changes only that stream.
_SALT = int(os.environ.get("LANE_SEED_SALT", "0"))
SEEDS = {
    "mix": 0x4F47_0001,
    "FP64": 0x4F47_6401,
    "FP32": 0x4F47_3201,
    "FP16": 0x4F47_1601,
    "BF16": 0x4F47_BF01,
    "W_FP16": 0x4F47_1632,
    "W_BF16": 0x4F47_BF32,
    "reset": 0x4F47_0E57,
    "input_bits": 0x4F47_0B17,
}
# A nonzero salt (run.py --salt, for longer soak runs) moves every stream to
# other seeds; CI runs with salt 0, the seeds above.
SEEDS = {name: seed + 0x1_0000_0000 * _SALT for name, seed in SEEDS.items()}


def write_summary(test_name, stats):
    """Store a test's counts where the runner collects them."""
    SUMMARY_DIR.mkdir(parents=True, exist_ok=True)
    path = SUMMARY_DIR / f"{test_name}.json"
    path.write_text(json.dumps(stats.as_dict(), indent=1))


def finish(dut, test_name, stats):
    """Log and store the counts, then fail the test on any mismatch."""
    dut._log.info("%s counts:\n%s", test_name, stats.table())
    write_summary(test_name, stats)
    assert stats.failures() == 0, (
        f"{test_name}: {sum(stats.mismatches.values())} element mismatches, "
        f"{sum(stats.early_mismatches.values())} early-output mismatches, "
        f"{stats.protocol_errors} protocol errors, "
        f"{stats.residue_errors} residue checker errors (first: "
        f"{stats.reports[0] if stats.reports else '-'})"
    )

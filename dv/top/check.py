"""Float-model comparison after the recorded top-level runs (float_*, rand_* and highway_echo_*)."""

import sys
from pathlib import Path

sys.dont_write_bytecode = True

if __name__ == "__main__":
    folder = Path(sys.argv[1])
    # The float model has one branch, so the two-branch highway run writes no record
    recorded = folder.name.startswith(("float_", "rand_")) or (
        folder.name.startswith("highway_echo_") and not folder.name.endswith("_2b"))
    if not recorded:
        sys.exit(0)
    sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "py"))
    import top_float

    sys.exit(top_float.main(folder))

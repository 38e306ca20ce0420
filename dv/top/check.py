"""Float-model comparison after the recorded top-level runs (float_* and rand_*)."""

import sys
from pathlib import Path

sys.dont_write_bytecode = True

if __name__ == "__main__":
    folder = Path(sys.argv[1])
    if not folder.name.startswith(("float_", "rand_")):
        sys.exit(0)
    sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "py"))
    import top_float

    sys.exit(top_float.main(folder))

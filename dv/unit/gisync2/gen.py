#!/usr/bin/env python3
"""Two-branch vectors for vb_gisync, same scenarios as the single-branch test: gen.py OUTDIR SEED."""
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "gisync"))
import gen  # noqa: E402

if __name__ == "__main__":
    gen.main(branches=2)

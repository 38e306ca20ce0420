"""Bit-accurate model of vb_fint, written from doc/fint.rst."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tint"))
from tint_model import CARRIERS, CENTRE, GRID, rotate, rotation_index, sat18  # noqa: E402

FFT_SIZE = {"2K": 2048, "8K": 8192}
COEF_ONE = 1 << 14
ROWS = {("2D", "first"): 0, ("2D", "inner"): 3, ("2D", "last"): 6,
        ("1D", "first"): 9, ("1D", "inner"): 21, ("1D", "last"): 33}


def lagrange_rows():
    """Cubic Lagrange coefficients in Q2.14 for every set and phase (64 rows of 4 taps)."""
    rows = [[0, 0, 0, 0] for _ in range(64)]
    for est, spacing in (("2D", 3), ("1D", 12)):
        for kind, nodes, shift in (("first", (0, 1, 2, 3), 0), ("inner", (-1, 0, 1, 2), 0),
                                   ("last", (0, 1, 2, 3), 2)):
            nodes = np.array(nodes, dtype=float)
            for phase in range(spacing):
                x = shift + phase / spacing
                coefs = [np.prod([(x - xj) / (xi - xj) for xj in nodes if xj != xi]) for xi in nodes]
                quantized = np.clip(np.rint(np.array(coefs) * COEF_ONE), -32768, 32767)
                rows[ROWS[(est, kind)] + phase] = [int(c) for c in quantized]
    return rows


def point_count(mode, est, phase):
    if est == "2D":
        return GRID[mode]
    return (CARRIERS[mode] - 1) // 12 + (1 if phase == 0 else 0)


def interpolate(mode, est, phase, tau, grid, rows):
    """grid: list of (own, valid, (re, im)) for every grid position. Returns the N-bin image."""
    size = FFT_SIZE[mode]
    centre = CENTRE[mode]
    tau_mod = tau % 8192
    spacing = 3 if est == "2D" else 12
    offset = 0 if est == "2D" else 3 * phase

    # Pre-rotation, fill of invalid points
    points = []
    fill = (0, 0)
    for g, (own, valid, value) in enumerate(grid):
        pre = rotate(value if valid else (0, 0),
                     rotation_index(mode, ((3 * g - centre) * tau_mod) % 8192, 1))
        if est == "2D" or g % 4 == phase:
            if valid:
                fill = pre
            points.append(fill)
    count = point_count(mode, est, phase)
    assert len(points) == count

    image = [(0, 0)] * size
    for k in range(CARRIERS[mode]):
        g, rem = divmod(k, 3)
        if rem == 0 and grid[g][0]:
            out = grid[g][2]
        else:
            interval, phi = divmod(k - offset, spacing)
            if interval < 0 or interval >= count - 1:
                first = 0 if interval < 0 else count - 1
                taps = [points[first]] * 4
                coefs = [COEF_ONE, 0, 0, 0]
            else:
                if interval == 0:
                    kind, first = "first", 0
                elif interval == count - 2:
                    kind, first = "last", count - 4
                else:
                    kind, first = "inner", interval - 1
                taps = points[first:first + 4]
                coefs = rows[ROWS[(est, kind)] + phi]
            filtered = tuple(sat18((sum(c * t[part] for c, t in zip(coefs, taps)) + (1 << 13)) >> 14)
                             for part in (0, 1))
            out = rotate(filtered, rotation_index(mode, (-(k - centre) * tau_mod) % 8192, 1))
        image[(k - centre) % size] = out
    return image

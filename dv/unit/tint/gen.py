#!/usr/bin/env python3
"""Vectors for tb_tint: pilot stores, interpolation jobs and data-delay jobs with expected results."""
import cmath
import math
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import tint_model as tm  # noqa: E402

SCALE = 8192
TOLERANCE = 4
# Phase step per symbol of the slip runs, in turns. The testbench allows 8% of
# the true channel there: linear interpolation of the step stays within 5%,
# and an estimate or a data slot one symbol off is 15.7% away.
SLIP_STEP = 9.0 / 360.0


class Channel:
    """Paths fixed in absolute time, seen through a window starting at win."""

    def __init__(self, rng, paths, doppler, step=0.0):
        self.paths = [(rng.uniform(0.3, 0.7) * cmath.exp(2j * math.pi * rng.random()), delay)
                      for delay in paths]
        self.doppler = doppler
        self.step = step

    def response(self, mode, carrier, symbol, win):
        n = 8192 if mode == "8K" else 2048
        k_bin = (carrier - tm.CENTRE[mode]) % n
        h = 0
        for index, (gain, delay) in enumerate(self.paths):
            turn = cmath.exp(2j * math.pi * self.doppler * symbol * (index + 1))
            h += gain * turn * cmath.exp(-2j * math.pi * k_bin * (delay - win) / n)
        return h * cmath.exp(2j * math.pi * self.step * symbol)


def quantize(h):
    return (tm.sat18(math.floor(h.real * SCALE + 0.5)), tm.sat18(math.floor(h.imag * SCALE + 0.5)))


def cp_table(rng, mode, count):
    grid = tm.GRID[mode]
    picks = set(rng.sample(range(1, grid - 1), count - 4))
    # Neighbouring grid positions and both band edges
    picks.update({93, 94, 0, grid - 1})
    return sorted(3 * g for g in picks)[:count]


class Writer:
    def __init__(self, outdir):
        self.cmds = open(os.path.join(outdir, "cmds.txt"), "w")
        self.expect = open(os.path.join(outdir, "expect.txt"), "w")

    def close(self):
        self.cmds.write("end\n")
        self.cmds.close()
        self.expect.close()


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    rng = random.Random(seed)
    model = tm.TintModel()
    out = Writer(outdir)
    checks = {"physical": 0, "interp": 0, "missing": 0, "slip grid": 0, "slip data": 0}
    mode_codes = {"2K": 0, "8K": 1}
    data_slots = {}

    def store(mode, tag, epoch, win, channel, symbol, cps, abort_after=None):
        desc = dict(tag=tag % tm.TAG_MOD, epoch=epoch % 16, phase=tag % 4, win=win % 8192, mode=mode)
        grid_cp = {k // 3 for k in cps}
        pilots = []
        for grid in range(tm.GRID[mode]):
            scattered = grid % 4 == desc["phase"]
            continual = grid in grid_cp
            if scattered or continual:
                h = channel.response(mode, 3 * grid, symbol, win)
                pilots.append((grid, int(scattered), int(continual), quantize(h)))
        head = "store_abort" if abort_after is not None else "store"
        out.cmds.write(f"{head} {desc['tag']} {desc['epoch']} {desc['phase']} {desc['win']} "
                       f"{mode_codes[mode]} {len(pilots)} {abort_after or 0}\n")
        for grid, sc, cp, (re, im) in pilots:
            out.cmds.write(f"{grid} {sc} {cp} {re} {im}\n")
        if abort_after is None:
            model.store(desc, pilots)
        else:
            model.reset()
        return desc

    def interp(desc, est_mode, cps, truth=None, output_truth=None, complete=False):
        result = model.interp(desc, est_mode, cps)
        if complete and any(not valid for _, _, valid, _ in result):
            raise SystemExit(f"gen: tag {desc['tag']} has a grid position without a pilot of its epoch")
        head = "interp" if output_truth is None else "interp_truth"
        out.cmds.write(f"{head} {desc['tag']} {desc['epoch']} {desc['phase']} {desc['win']} "
                       f"{mode_codes[desc['mode']]} {1 if est_mode == '1D' else 0}\n")
        for grid, own, valid, (re, im) in result:
            out.expect.write(f"{grid} {own} {valid} {re} {im}")
            if output_truth is not None:
                # True channel of the output symbol in its own window, for the testbench
                channel, symbol = output_truth
                h = channel.response(desc["mode"], 3 * grid, symbol, desc["win"])
                out.expect.write(f" {round(h.real * SCALE)} {round(h.imag * SCALE)}")
                checks["slip grid"] += valid
            out.expect.write("\n")
        checks["interp"] += 1
        if truth is not None:
            # Static channel: every value must match the true response in the target window
            channel, symbol = truth
            for grid, own, valid, value in result:
                if not valid:
                    continue
                h = quantize(channel.response(desc["mode"], 3 * grid, symbol, desc["win"]))
                error = max(abs(value[0] - h[0]), abs(value[1] - h[1]))
                if error > TOLERANCE:
                    raise SystemExit(f"gen: model misses the true channel at grid {grid} of tag "
                                     f"{desc['tag']} by {error} LSB")
                checks["physical"] += 1

    def store_desc(desc, channel, symbol, cps):
        grid_cp = {k // 3 for k in cps}
        pilots = []
        for grid in range(tm.GRID[desc["mode"]]):
            scattered = grid % 4 == desc["phase"]
            continual = grid in grid_cp
            if scattered or continual:
                h = channel.response(desc["mode"], 3 * grid, symbol, desc["win"])
                pilots.append((grid, int(scattered), int(continual), quantize(h)))
        out.cmds.write(f"store {desc['tag']} {desc['epoch']} {desc['phase']} {desc['win']} "
                       f"{mode_codes[desc['mode']]} {len(pilots)} 0\n")
        for grid, sc, cp, (re, im) in pilots:
            out.cmds.write(f"{grid} {sc} {cp} {re} {im}\n")
        model.store(desc, pilots)

    def interp_missing(desc, est_mode):
        # No grid value is defined for a target that is not stored, only the flag
        if any(d is not None and d["tag"] == desc["tag"] for d in model.desc):
            raise SystemExit(f"gen: tag {desc['tag']} is stored and cannot be a missing target")
        out.cmds.write(f"interp_missing {desc['tag']} {desc['epoch']} {desc['phase']} {desc['win']} "
                       f"{mode_codes[desc['mode']]} {1 if est_mode == '1D' else 0}\n")
        checks["missing"] += 1

    def set_cps(cps):
        out.cmds.write(f"cptable {len(cps)} " + " ".join(str(k) for k in cps) + "\n")

    def data_job(mode, write_slot, read_slot, after_reset=False, values=None, truth=None):
        """A slot of None skips that side. truth: true carriers of the symbol that is read."""
        count = tm.CARRIERS[mode]
        if values is None:
            values = [(rng.randint(-tm.MANT_MAX, tm.MANT_MAX), rng.randint(-tm.MANT_MAX, tm.MANT_MAX))
                      for _ in range(count)]
        read_ok = read_slot is not None and read_slot in data_slots
        rs = read_slot if read_ok else 3
        ws = 3 if write_slot is None else write_slot
        head = "data_after_reset" if after_reset else ("data" if truth is None else "data_truth")
        out.cmds.write(f"{head} {mode_codes[mode]} {ws} {rs}\n")
        if write_slot is not None:
            for re, im in values:
                out.cmds.write(f"{re} {im}\n")
        if read_ok:
            for index, (re, im) in enumerate(data_slots[read_slot]):
                out.expect.write(f"{re} {im}")
                if truth is not None:
                    out.expect.write(f" {round(truth[index].real * SCALE)} {round(truth[index].imag * SCALE)}")
                    checks["slip data"] += 1
                out.expect.write("\n")
        if write_slot is not None:
            data_slots[write_slot] = values

    def slip_run(mode, first_tag, epoch, win, moves, symbols, cps):
        """Symbols in the order of the job list, with a channel that turns by SLIP_STEP every
        symbol: store n, interpolate n - 3 and read its data slot, write n into that slot. From
        the fourth symbol of the epoch on, every grid value and data carrier of the output
        symbol is checked against its true channel."""
        channel = Channel(rng, [5, 90], 0.0, SLIP_STEP)
        descs = {}
        carriers = {}
        data_slots.clear()
        for n in range(symbols):
            win += moves.get(n, 0)
            tag = first_tag + n
            symbol_data = []
            truth_data = []
            for k in range(tm.CARRIERS[mode]):
                point = cmath.exp(0.5j * math.pi * rng.randrange(4) + 0.25j * math.pi)
                h = channel.response(mode, k, n, win) * point
                truth_data.append(h)
                symbol_data.append(quantize(h))
            carriers[n] = truth_data
            desc = dict(tag=tag % tm.TAG_MOD, epoch=epoch, phase=(tag + 1) % 4, win=win % 8192,
                        mode=mode)
            store_desc(desc, channel, n, cps)
            descs[n] = desc
            if n >= 3:
                out_symbol = n - 3
                checked = out_symbol >= 3
                interp(descs[out_symbol], "2D", cps,
                       output_truth=(channel, out_symbol) if checked else None)
                data_job(mode, None, out_symbol % 3,
                         truth=carriers[out_symbol] if checked else None)
            data_job(mode, n % 3, None, values=symbol_data)

    # 8K: a static channel with window moves, then a drop, Doppler, and a double drop
    mode = "8K"
    cps = cp_table(rng, mode, 177)
    set_cps(cps)
    static = Channel(rng, [0, 37, 240], 0.0)
    moving = Channel(rng, [3, 120], 0.01)
    wins = {}
    stored = {}
    win = 40
    for tag in range(12):
        if tag in (5, 8, 10):
            win += {5: 3, 8: -2, 10: 700}[tag]
        wins[tag] = win
        stored[tag] = store(mode, tag, 0, win, static, tag, cps)
        if tag >= 3:
            target = tag - 3
            interp(stored[target], "1D" if target == 6 else "2D", cps,
                   truth=(static, target) if target != 6 else None)
        if tag == 4:
            data_job(mode, 0, None)
        if tag == 6:
            data_job(mode, 1, 0)
    # Tag 12 dropped, epoch 1 with Doppler. The dropped tag is asked for once as
    # a target, which must set the missing flag until the next job clears it.
    pending = [9, 10, 11]
    for tag in range(13, 23):
        win += rng.choice([0, 0, 1, -1])
        stored[tag] = store(mode, tag, 1, win, moving, tag, cps)
        if tag == 14:
            dropped = dict(tag=12, epoch=1, phase=0, win=wins[11] % 8192, mode=mode)
            interp_missing(dropped, "2D")
        target = pending.pop(0)
        interp(stored[target], "2D", cps)
        pending.append(tag)
    # Tags 23 and 24 dropped, epoch 2
    for tag in range(25, 31):
        win += rng.choice([0, 2, -3])
        stored[tag] = store(mode, tag, 2, win, moving, tag, cps)
        target = pending.pop(0)
        interp(stored[target], "1D" if tag == 29 else "2D", cps)
        pending.append(tag)
    # Single drops two symbols apart, so that three epochs meet in the store
    epoch = 2
    for tag in range(32, 40):
        if tag in (32, 34, 36):
            epoch += 1
        win += rng.choice([0, 1])
        stored[tag] = store(mode, tag, epoch, win, moving, tag, cps)
        target = pending.pop(0)
        interp(stored[target], "2D", cps)
        pending.append(tag)
    data_job(mode, 2, 1)

    # Phase steps with window moves, after a gap in the tags
    slip_run(mode, 1000, 7, win, {4: 1, 7: -1, 8: 3, 11: -2}, 14, cps)

    # 2K: reset in the middle of a store, then a fresh epoch from lock
    mode = "2K"
    cps = cp_table(rng, mode, 45)
    set_cps(cps)
    store(mode, 100, 5, 10, static, 100, cps, abort_after=57)
    win = 300
    stored = {}
    for tag in range(200, 211):
        if tag == 205:
            win += 5
        stored[tag] = store(mode, tag, 6, win, static, tag, cps)
        if tag >= 203:
            one_dim = tag == 207
            interp(stored[tag - 3], "1D" if one_dim else "2D", cps,
                   truth=None if one_dim else (static, tag - 3))
    data_slots.clear()
    data_job(mode, 2, None)
    data_job(mode, 0, 2)
    # Data RAMs keep their contents through reset, and a job may start in the first cycle after it
    data_job(mode, 1, 0, after_reset=True)

    # Two and then three windows dropped in a row on a static channel. Every
    # symbol of an old epoch that leaves after the drop still has a pilot of its
    # epoch at every grid position, in the right timing.
    pending = []
    epoch = 10
    win = 60
    for tag in range(400, 430):
        if tag in (408, 409, 418, 419, 420):
            continue
        if tag in (410, 421):
            epoch += 1
        win += {403: 4, 412: -3, 422: 9}.get(tag, 0)
        stored[tag] = store(mode, tag, epoch, win, static, tag, cps)
        pending.append(tag)
        if len(pending) == 4:
            target = pending.pop(0)
            interp(stored[target], "2D", cps, truth=(static, target), complete=True)

    slip_run(mode, 300, 9, 20, {5: 1, 6: 1, 9: -1}, 12, cps)

    # Drops that keep the epoch: gaps of one to three tags, then every other
    # window, on a static channel with window moves. Pilots from before each gap
    # fill the phases that the kept symbols around it lack.
    pending = []
    win = 90
    kept = [500, 501, 502, 503, 505, 508, 509, 511, 514, 516, 517, 520, 522, 524, 526, 528, 530,
            532, 533]
    for tag in kept:
        win += {505: 6, 514: -4, 524: 11}.get(tag, 0)
        stored[tag] = store(mode, tag, 13, win, static, tag, cps)
        pending.append(tag)
        if len(pending) == 4:
            target = pending.pop(0)
            interp(stored[target], "2D", cps, truth=(static, target), complete=True)

    out.close()
    print(f"gen: {checks['interp']} interpolation jobs, {checks['missing']} with a missing target, "
          f"{checks['physical']} values checked against the true channel")
    print(f"gen: slip runs: {checks['slip grid']} grid values and {checks['slip data']} data carriers "
          f"for the testbench to check against the true channel")
    for name, count in sorted(model.cover.items()):
        print(f"gen: {name}: {count}")


if __name__ == "__main__":
    main()

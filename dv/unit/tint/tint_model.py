"""Bit-accurate model of vb_tint, written from doc/tint.rst."""
import math

TAG_MOD = 1 << 16
GRID = {"2K": 569, "8K": 2273}
CARRIERS = {"2K": 1705, "8K": 6817}
CENTRE = {"2K": 852, "8K": 3408}
MANT_MAX = (1 << 17) - 1
SINE = [math.floor((1 << 14) * math.sin(2 * math.pi * i / 8192) + 0.5) for i in range(2049)]


def sat18(x):
    return max(-MANT_MAX, min(MANT_MAX, x))


def trig(index):
    """Sine and cosine of 2 pi index / 8192 in Q1.14 as the rotator folds them."""
    quadrant = (index >> 11) & 3
    low = index & 2047
    a = SINE[low]
    b = SINE[2048 - low]
    if quadrant == 0:
        return a, b
    if quadrant == 1:
        return b, -a
    if quadrant == 2:
        return -a, -b
    return -b, a


def rotate(value, index):
    """value * exp(+j 2 pi index / 8192), rounded half up, saturated to 18 bits."""
    re, im = value
    s, c = trig(index)
    out_re = (re * c - im * s + (1 << 13)) >> 14
    out_im = (re * s + im * c + (1 << 13)) >> 14
    return sat18(out_re), sat18(out_im)


def rotation_index(mode, bin_index, delay):
    product = (bin_index * delay) % 8192
    if mode == "8K":
        return product
    return (product % 2048) << 2


def bin_of_grid(mode, grid):
    return (3 * grid - CENTRE[mode]) % 8192


def blend(older, newer, j):
    return tuple((j * o + (4 - j) * n + 2) >> 2 for o, n in zip(older, newer))


class TintModel:
    def __init__(self):
        self.slots = [dict() for _ in range(4)]
        self.cover = {}
        self.reset()

    def count(self, name):
        self.cover[name] = self.cover.get(name, 0) + 1

    def reset(self):
        self.desc = [None] * 4
        self.wr_slot = 0
        self.latest = {}
        self.own = None

    def store(self, desc, pilots):
        """desc: dict tag, epoch, phase, win, mode. pilots: list of (grid, sc, cp, (re, im))."""
        tag = desc["tag"]
        # Slots whose writer is this symbol, back in store order to an empty slot or one
        # with its pilot phase
        written = []
        for k in (1, 2, 3):
            s = (self.wr_slot - k) % 4
            d = self.desc[s]
            if d is None or d["phase"] == desc["phase"]:
                break
            written.append(s)
        own_slot = self.wr_slot
        self.desc[own_slot] = dict(desc)
        self.wr_slot = (self.wr_slot + 1) % 4
        mode = desc["mode"]
        for grid, scattered, continual, value in pilots:
            self.slots[own_slot][grid] = (1, value)
            if not scattered:
                continue
            latest = self.latest.get(grid)
            self.latest[grid] = dict(tag=tag, epoch=desc["epoch"], win=desc["win"], value=value)
            if continual:
                continue
            if latest is not None:
                delay = (desc["win"] - latest["win"]) % 8192
                older = rotate(latest["value"], rotation_index(mode, bin_of_grid(mode, grid), delay))
            partner = (latest is not None and latest["epoch"] == desc["epoch"]
                       and latest["tag"] == (tag - 4) % TAG_MOD)
            for s in written:
                epoch = self.desc[s]["epoch"]
                j = (tag - self.desc[s]["tag"]) % TAG_MOD
                if j <= 3 and partner:
                    entry = (1, blend(older, value, j))
                    self.count("store interpolated")
                elif j <= 3 and epoch == desc["epoch"]:
                    entry = (1, value)
                    self.count("store held later pilot")
                elif latest is not None and epoch == latest["epoch"]:
                    entry = (1, older)
                    self.count("store held earlier pilot" if j <= 3
                               else "store held earlier pilot across a gap")
                else:
                    entry = (0, (0, 0))
                    self.count("store invalid")
                self.slots[s][grid] = entry

    def interp(self, target, est_mode, cp_table):
        """Grid stream of the target: list of (grid, own, valid, (re, im))."""
        mode = target["mode"]
        tslot = None
        for s in range(4):
            d = self.desc[s]
            if d is not None and d["tag"] == target["tag"]:
                tslot = s
        assert tslot is not None, "target not stored"
        # Writer of each phase offset: the first symbol stored after the target with that phase
        writers = {}
        for k in range(1, (self.wr_slot - tslot - 1) % 4 + 1):
            d = self.desc[(tslot + k) % 4]
            r = (d["phase"] - target["phase"]) % 4
            if r and r not in writers:
                writers[r] = d
        cp_grid = {k // 3 for k in cp_table}
        out = []
        for grid in range(GRID[mode]):
            own = (grid % 4 == target["phase"]) or (grid in cp_grid)
            offset = (grid - target["phase"]) % 4
            valid, value, delay = 0, (0, 0), 0
            if own:
                valid, value = self.slots[tslot][grid]
                self.count("read own pilot")
            elif est_mode == "1D":
                self.count("read one-dimensional gap")
            elif offset in writers:
                valid, value = self.slots[tslot][grid]
                if not valid:
                    value = (0, 0)
                writer = writers[offset]
                delay = (target["win"] - writer["win"]) % 8192
                if writer["tag"] != (target["tag"] + offset) % TAG_MOD:
                    self.count("read from writer across a gap")
                self.count("read from writer" if valid else "read invalid from writer")
            else:
                latest = self.latest.get(grid)
                if latest is not None and latest["epoch"] == target["epoch"]:
                    valid, value = 1, latest["value"]
                    delay = (target["win"] - latest["win"]) % 8192
                    self.count("read latest pilot")
                else:
                    self.count("read invalid, no pilot in epoch")
            value = rotate(value, rotation_index(mode, bin_of_grid(mode, grid), delay))
            out.append((grid, int(own), valid, value))
        return out

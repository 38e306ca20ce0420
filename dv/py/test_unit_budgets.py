"""The settle times of the unit SDC add up across the wiring of vb_top."""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
GLUE_STEP = 0.03


def tcl_block(text, name):
    """Body of `set NAME { ... }`, braces balanced."""
    match = re.search(r"^set " + name + r" \{", text, re.M)
    if not match:
        raise ValueError(f"no set {name} in the SDC")
    depth = 1
    index = match.end()
    while depth:
        if text[index] == "{":
            depth += 1
        elif text[index] == "}":
            depth -= 1
        index += 1
    return text[match.end():index - 1]


def read_sdc():
    text = (ROOT / "syn" / "constraint.sdc").read_text()
    settle = {}
    for line in tcl_block(text, "settle").splitlines():
        fields = line.split()
        if fields:
            settle[fields[0]] = float(fields[1])
    ports = {}
    body = tcl_block(text, "unit_ports")
    for unit, entries in re.findall(r"(\w+) \{([^{}]*)\}", body):
        tokens = entries.split()
        ports[unit] = list(zip(tokens[0::2], tokens[1::2]))
    return settle, ports


def read_units():
    text = (ROOT / "syn" / "run.sh").read_text()
    block = re.search(r"^units=\((.*?)^\)", text, re.M | re.S).group(1)
    return [entry.split(":")[0] for entry in block.split()]


def read_top():
    """(module, port, expression) of every unit port connected in vb_top."""
    connections = []
    module = None
    for line in (ROOT / "rtl" / "top" / "vb_top.sv").read_text().splitlines():
        start = re.match(r"^\s*(vb_\w+)\b", line)
        if start:
            module = start.group(1)
        port = re.match(r"^\s*\.(\w+)\s*\((.*)\),?\s*$", line)
        if port and module and port.group(1)[:2] in ("i_", "o_"):
            connections.append((module, port.group(1), port.group(2).strip()))
        if re.match(r"^\s*\);", line):
            module = None
    return connections


def plain_net(expression):
    """Net name of a connection that is a bare net, with an optional index."""
    match = re.fullmatch(r"(\w+)(?:\[\w+\])?", expression)
    return match.group(1) if match else None


def is_gate(expression):
    """Whether a connection has logic in it, not only selects, casts and concatenation."""
    bare = re.sub(r"\[[^\]]*\]", "", expression)
    return re.search(r"[!~&|^?<>=+\-*]", bare) is not None


def main():
    settle, ports = read_sdc()
    units = read_units()
    connections = read_top()
    errors = []

    # Every unit has its table, every signal a settle time between 0 and 1
    if sorted(units) != sorted(ports):
        errors.append(f"units of run.sh {sorted(units)} and of the SDC {sorted(ports)} differ")
    used = set()
    for unit, entries in ports.items():
        if ("i_rst_n", "reset") not in entries:
            errors.append(f"{unit}: no reset entry")
        for port, signal in entries:
            used.add(signal)
            if signal not in settle:
                errors.append(f"{unit}.{port}: unknown signal {signal}")
    for signal, value in settle.items():
        if not 0.0 < value < 1.0:
            errors.append(f"{signal}: settle time {value} outside the period")
        if signal not in used:
            errors.append(f"{signal}: on no port")

    def entry(unit, port):
        """Signal of a whole port, and of each of its bits listed on their own."""
        whole = None
        bits = {}
        for name, signal in ports.get(unit, []):
            bit = re.fullmatch(re.escape(port) + r"\[(\d+)\]", name)
            if name == port:
                whole = signal
            elif bit:
                bits[int(bit.group(1))] = signal
        return whole, bits

    # Both ends of a bare net between units carry the same signal
    nets = {}
    for module, port, expression in connections:
        net = plain_net(expression)
        if net and module in ports:
            nets.setdefault(net, []).append((module, port))
    checked = 0
    for net, ends in sorted(nets.items()):
        drivers = [end for end in ends if end[1].startswith("o_")]
        receivers = [end for end in ends if end[1].startswith("i_")]
        if not drivers or not receivers:
            continue
        for driver in drivers:
            for receiver in receivers:
                checked += 1
                if entry(*driver) != entry(*receiver):
                    errors.append(f"net {net}: {driver[0]}.{driver[1]} {entry(*driver)} against "
                                  f"{receiver[0]}.{receiver[1]} {entry(*receiver)}")

    # An input behind a gate of vb_top settles after every unit output feeding it
    outputs = {}
    for module, port, expression in connections:
        net = plain_net(expression)
        if net and port.startswith("o_") and module in ports:
            outputs[net] = (module, port)
    gated = 0
    for module, port, expression in connections:
        if not port.startswith("i_") or not is_gate(expression) or module not in ports:
            continue
        for net in set(re.findall(r"\b[a-z]\w*\b", expression)):
            if net not in outputs:
                continue
            gated += 1
            before = settle.get(entry(*outputs[net])[0] or "", 0.5)
            after = settle.get(entry(module, port)[0] or "", 0.5)
            if after < before + GLUE_STEP - 1e-9:
                errors.append(f"{module}.{port} settles at {after}, less than {GLUE_STEP} after "
                              f"{outputs[net][0]}.{outputs[net][1]} at {before}")

    print(f"{len(ports)} units, {len(settle)} signals, {checked} net ends and "
          f"{gated} gated inputs compared")
    for error in errors:
        print(f"ERROR {error}")
    if errors:
        print("FAIL")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())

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


def entry(ports, unit, port):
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


def check(errors):
    assert not errors, "; ".join(errors)


def test_every_unit_listed():
    _, ports = read_sdc()
    units = read_units()
    errors = []
    if sorted(units) != sorted(ports):
        errors.append(f"units of run.sh {sorted(units)} and of the SDC {sorted(ports)} differ")
    for unit, entries in ports.items():
        if ("i_rst_n", "reset") not in entries:
            errors.append(f"{unit}: no reset entry")
    check(errors)


def test_every_signal_used_and_in_the_period():
    settle, ports = read_sdc()
    errors = []
    used = set()
    for unit, entries in ports.items():
        for port, signal in entries:
            used.add(signal)
            if signal not in settle:
                errors.append(f"{unit}.{port}: unknown signal {signal}")
    for signal, value in settle.items():
        if not 0.0 < value < 1.0:
            errors.append(f"{signal}: settle time {value} outside the period")
        if signal not in used:
            errors.append(f"{signal}: on no port")
    check(errors)


def test_both_ends_of_a_net_agree():
    _, ports = read_sdc()
    nets = {}
    for module, port, expression in read_top():
        net = plain_net(expression)
        if net and module in ports:
            nets.setdefault(net, []).append((module, port))
    errors = []
    checked = 0
    for net, ends in sorted(nets.items()):
        drivers = [end for end in ends if end[1].startswith("o_")]
        receivers = [end for end in ends if end[1].startswith("i_")]
        for driver in drivers:
            for receiver in receivers:
                checked += 1
                if entry(ports, *driver) != entry(ports, *receiver):
                    errors.append(f"net {net}: {driver[0]}.{driver[1]} {entry(ports, *driver)} "
                                  f"against {receiver[0]}.{receiver[1]} {entry(ports, *receiver)}")
    print(f"{checked} driver and receiver pairs compared")
    assert checked > 100, f"only {checked} pairs found in vb_top"
    check(errors)


def test_gated_inputs_settle_later():
    settle, ports = read_sdc()
    connections = read_top()
    outputs = {}
    for module, port, expression in connections:
        net = plain_net(expression)
        if net and port.startswith("o_") and module in ports:
            outputs[net] = (module, port)
    errors = []
    gated = 0
    for module, port, expression in connections:
        if not port.startswith("i_") or not is_gate(expression) or module not in ports:
            continue
        for net in set(re.findall(r"\b[a-z]\w*\b", expression)):
            if net not in outputs:
                continue
            gated += 1
            before = settle.get(entry(ports, *outputs[net])[0] or "", 0.5)
            after = settle.get(entry(ports, module, port)[0] or "", 0.5)
            if after < before + GLUE_STEP - 1e-9:
                errors.append(f"{module}.{port} settles at {after}, less than {GLUE_STEP} after "
                              f"{outputs[net][0]}.{outputs[net][1]} at {before}")
    print(f"{gated} gated inputs compared")
    assert gated > 0, "no gated input found in vb_top"
    check(errors)


if __name__ == "__main__":
    sys.path.insert(0, str(Path(__file__).resolve().parent))
    from checks import run_tests

    sys.exit(run_tests(globals()))

#!/usr/bin/env python3
"""Check that every connection between laid-out units leaves time for its wire."""

import argparse
import collections
import glob
import os
import re
import sys

# Modules laid out whole, by unit name. Only the distributed top instantiates
# the normalize path directly, with the parameter of its wrapper.
UNITS = {
    "bz_ctrl": "ctrl",
    "bz_chan": "chan",
    "bz_mf": "mf",
    "bz_seq": "seq",
    "bz_xform": "xform",
    "bz_demap": "demap",
    "bz_comb": "comb",
    "bz_chan_norm": "chan_dnorm",
    "bz_ce_ctrl": "ce_ctrl",
    "bz_ce_in": "ce_in",
    "bz_ce_idft": "ce_idft",
    "bz_ce_noise": "ce_noise",
    "bz_ce_dft": "ce_dft",
    "bz_ce_out": "ce_out",
    "bz_pc_ctrl": "pc_ctrl",
    "bz_pc_load": "pc_load",
    "bz_pc_inv": "pc_inv",
    "bz_pc_pow": "pc_pow",
    "bz_pc_sym": "pc_sym",
    "bz_pc_ant": "pc_ant",
}

# Modules laid out by their parts, keyed by module or instance name. The rest
# of such a module (its own registers and small instances) has no layout.
# Every solver column is laid out on its own, column 0 as sol_col and column
# k as sol_colk, because a column's logic depends on its index.
SPLIT = {
    "bz_solver": {"bz_sol_front": "sol_front", "bz_sol_col": "sol_col[]", "bz_sol_back": "sol_back",
                  "bz_sol_io": "sol_io"},
}


def column_unit(index):
    return "sol_col" if index == 0 else f"sol_col{index}"


# Instances that carry no data between units
IGNORED = {"bz_rst_sync"}
IGNORED_PORTS = {"clk", "rst_n"}


class CheckError(Exception):
    pass


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def find_modules(roots):
    modules = {}
    for root in roots:
        for path in glob.glob(os.path.join(root, "**", "*.v"), recursive=True):
            with open(path) as handle:
                text = strip_comments(handle.read())
            for match in re.finditer(r"\bmodule\s+(\w+)", text):
                modules[match.group(1)] = text
    return modules


def directions(text):
    ports = {}
    for match in re.finditer(r"\b(input|output)\s+(?:wire|reg)?\s*(?:signed\s*)?(?:\[[^\]]*\]\s*)?(\w+)", text):
        ports[match.group(2)] = match.group(1)
    return ports


def localparams(text, known):
    values = dict(known)
    for match in re.finditer(r"\b(?:localparam|parameter)\s+(?:integer\s+)?(\w+)\s*=\s*([^;,]+)", text):
        try:
            values[match.group(1)] = int(eval_index(match.group(2), values))
        except CheckError:
            pass
    return values


def eval_index(expr, values):
    names = re.findall(r"[A-Za-z_]\w*", expr)
    if any(name not in values for name in names):
        raise CheckError(f"cannot evaluate {expr!r}")
    if not re.fullmatch(r"[\w\s+\-*/()]+", expr):
        raise CheckError(f"cannot evaluate {expr!r}")
    return eval(expr, {"__builtins__": {}}, values)


def unroll(text, values):
    """Instances of a module body, with generate loops unrolled."""
    loop = re.compile(r"for\s*\(\s*(\w+)\s*=\s*([^;]+);\s*\1\s*<\s*([^;]+);[^)]*\)\s*begin\s*(?::\s*\w+)?")
    instances = []
    position = 0
    while True:
        match = loop.search(text, position)
        chunk = text[position:match.start()] if match else text[position:]
        instances += parse_instances(chunk, values)
        if not match:
            return instances
        depth = 1
        index = match.end()
        for token in re.finditer(r"\b(begin|end)\b", text[match.end():]):
            depth += 1 if token.group(1) == "begin" else -1
            if depth == 0:
                index = match.end() + token.start()
                break
        body = text[match.end():index]
        start = int(eval_index(match.group(2), values))
        stop = int(eval_index(match.group(3), values))
        for value in range(start, stop):
            inner = dict(values)
            inner[match.group(1)] = value
            for instance in unroll(body, inner):
                instance["name"] = f"{instance['name']}[{value}]"
                instances.append(instance)
        position = index + 3


def parse_instances(text, values):
    found = []
    pattern = re.compile(r"\b(bz_\w+)\b\s*(?:#\s*\((?:[^()]|\([^()]*\))*\)\s*)?(\w+)\s*\(((?:[^()]|\((?:[^()]|\([^()]*\))*\))*)\)\s*;")
    for match in pattern.finditer(text):
        module, name, body = match.groups()
        if name in ("module",):
            continue
        pins = {}
        for pin in re.finditer(r"\.(\w+)\s*\(((?:[^()]|\([^()]*\))*)\)", body):
            pins[pin.group(1)] = nets_of(pin.group(2), values)
        found.append({"module": module, "name": name, "pins": pins})
    return found


def nets_of(expr, values):
    """Names of the signals an expression connects, with constant indexes kept."""
    nets = []
    expr = re.sub(r"\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+", " ", expr)
    for match in re.finditer(r"(?<![\w$`])([A-Za-z_]\w*)\s*(\[[^\]]*\])?", expr):
        name, index = match.groups()
        if name in values:
            continue
        if index and ":" not in index:
            try:
                name = f"{name}[{int(eval_index(index[1:-1], values))}]"
            except CheckError:
                pass
        nets.append(name)
    return nets


def includes(text, modules_text, roots):
    values = {}
    for name in re.findall(r'`include\s+"([^"]+)"', text):
        for root in roots:
            found = glob.glob(os.path.join(root, "**", name), recursive=True)
            if found:
                with open(found[0]) as handle:
                    values = localparams(strip_comments(handle.read()), values)
                break
    return values


def glue_text(text):
    """A module body without its instances and declarations."""
    text = re.sub(r"\bbz_\w+\s*(?:#\s*\((?:[^()]|\([^()]*\))*\)\s*)?\w+\s*\("
                  r"(?:[^()]|\((?:[^()]|\([^()]*\))*\))*\)\s*;", "", text)
    text = re.sub(r"\b(?:wire|reg)\b[^;=]*(=[^;]*)?;", lambda match: match.group(1) or "", text)
    text = re.sub(r"\b(input|output|localparam|parameter|integer|genvar)\b[^;]*;", "", text)
    return re.sub(r"\bmodule\b[^;]*;", "", text)


def constant_nets(text, values):
    nets = set()
    for match in re.finditer(r"\bassign\s+([^=;]+?)\s*=\s*([^;]+);", text):
        if not nets_of(match.group(2), values):
            nets.update(nets_of(match.group(1), values))
    return nets


def flatten(module, modules, roots, prefix, outer):
    """Endpoints of a module, (unit, instance, port, direction) per net.

    outer maps the module's own port names to the nets of the parent. Logic of
    a split module outside its parts is a glue endpoint, which has no layout."""
    text = modules[module]
    values = localparams(text, includes(text, modules, roots))
    ports = directions(text)
    endpoints = collections.defaultdict(list)

    def resolve(net):
        base = net.split("[")[0]
        if outer is None:
            return base
        if base in outer:
            return outer[base][0] if outer[base] else None
        return f"{prefix}:{net}"

    for instance in unroll(text, values):
        child = instance["module"]
        path = f"{prefix}.{instance['name']}" if prefix else instance["name"]
        unit = UNITS.get(child)
        if module in SPLIT:
            unit = SPLIT[module].get(child) or SPLIT[module].get(instance["name"])
            if unit and unit.endswith("[]"):
                index = re.search(r"\[(\d+)\]$", instance["name"])
                if not index:
                    raise CheckError(f"{path}: no column index in the instance name")
                unit = column_unit(int(index.group(1)))
        if child in IGNORED:
            continue
        if unit is None and child in SPLIT:
            inner = {pin: [resolve(net) for net in nets] for pin, nets in instance["pins"].items()}
            for net, ends in flatten(child, modules, roots, path, inner).items():
                endpoints[net] += ends
            continue
        if child not in modules:
            raise CheckError(f"{path}: module {child} not found")
        child_ports = directions(modules[child])
        for pin, nets in instance["pins"].items():
            if pin in IGNORED_PORTS:
                continue
            for net in nets:
                where = unit if unit else f"no layout ({child} {path})"
                key = resolve(net)
                if key is not None:
                    endpoints[key].append((where, path, pin, child_ports.get(pin, "unknown"), net))

    # Glue of a split module: nets its own logic reads or drives
    if module in SPLIT:
        glue = glue_text(text)
        mentioned = set(nets_of(glue, values))
        constants = constant_nets(glue, values)
        local = collections.defaultdict(list)
        for key, ends in endpoints.items():
            for end in ends:
                local[end[4]].append(end)
        for port, direction in ports.items():
            if port not in IGNORED_PORTS and port not in local:
                local[port] = []
        where = f"no layout ({module} glue)"
        for net, ends in local.items():
            base = net.split("[")[0]
            if net in constants or base in constants:
                continue
            touched = net in mentioned or base in mentioned
            driven = any(end[3] == "output" for end in ends)
            if base in ports:
                driven = driven or ports[base] == "input"
            if touched and driven:
                endpoints[resolve(net)].append((where, prefix, net, "input", net))
            elif touched and not driven:
                endpoints[resolve(net)].append((where, prefix, net, "output", net))
    return endpoints


def figure(word):
    return word if word in ("none", "through") else float(word)


def read_ports(path):
    """Per port, bits merged: the bit with the longest delay, and a bit that runs through."""
    if not os.path.isfile(path):
        raise CheckError(f"{path}: missing")
    ports = {}
    period = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words or words[0] in ("design", "end"):
                continue
            if words[0] == "period_ps":
                period = float(words[1])
            elif words[0] == "port" and len(words) == 6:
                try:
                    slack, latency, delay = (figure(word) for word in words[3:])
                except ValueError:
                    raise CheckError(f"{path}:{number}: unparsed line: {line.strip()!r}")
                base = words[1].split("[")[0]
                entry = ports.setdefault(base, {"direction": words[2], "bits": 0, "through": None,
                                                "delay": None, "latency": None, "bit": None})
                entry["bits"] += 1
                if delay == "through":
                    entry["through"] = entry["through"] or words[1]
                elif delay != "none" and (entry["delay"] is None or delay > entry["delay"]):
                    entry.update(delay=delay, latency=latency, bit=words[1])
            else:
                raise CheckError(f"{path}:{number}: unparsed line: {line.strip()!r}")
    if period is None:
        raise CheckError(f"{path}: no period")
    return period, ports


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tops", nargs="+", required=True)
    parser.add_argument("--sources", nargs="+", default=["rtl", "syn/pnr/parts"])
    parser.add_argument("--reports", required=True, help="folder of the layouts, one subfolder a unit")
    parser.add_argument("--report-path", default="{unit}/flow/reports/asap7/bz_{unit}/base/bz_ports.rpt")
    parser.add_argument("--wire-ps", type=float, default=150.0)
    parser.add_argument("--out")
    args = parser.parse_args()

    failures = []
    rows = {}
    unchecked = {}
    modules = find_modules(args.sources)
    reports = {}

    def report(unit):
        if unit not in reports:
            try:
                reports[unit] = read_ports(os.path.join(args.reports, args.report_path.format(unit=unit)))
            except CheckError as error:
                reports[unit] = error
        if isinstance(reports[unit], CheckError):
            raise reports[unit]
        return reports[unit]

    def side(unit, port):
        """Period and port figures of one side."""
        period, ports = report(unit)
        if port not in ports:
            raise CheckError(f"{unit}: port {port} not in its report")
        return period, ports[port]

    for top in args.tops:
        with open(top) as handle:
            match = re.search(r"\bmodule\s+(\w+)", strip_comments(handle.read()))
        name = match.group(1)
        for net, ends in flatten(name, modules, args.sources, "", None).items():
            drivers = [end for end in ends if end[3] == "output"]
            receivers = [end for end in ends if end[3] == "input"]
            for driver in drivers:
                for receiver in receivers:
                    key = (driver[0], driver[2], receiver[0], receiver[2])
                    if driver[0].startswith("no layout") or receiver[0].startswith("no layout"):
                        unchecked.setdefault(key, set()).add(name)
                        continue
                    if key in rows:
                        rows[key]["tops"].add(name)
                        continue
                    row = {"tops": {name}}
                    for role, (unit, _, port, _, _) in (("driver", driver), ("receiver", receiver)):
                        try:
                            row["period"], row[role] = side(unit, port)
                        except CheckError as error:
                            row["error"] = str(error)
                            break
                    rows[key] = row

    # The top-level tree is balanced, so the launch and capture registers of a
    # connection see the same clock. Each side's delay is measured from its own
    # register's clock in its own layout, which takes the launch and capture
    # latencies of the two layouts out of the sum.
    lines = []
    worst = None
    checked = 0
    for key, row in sorted(rows.items()):
        driver_unit, driver_port, receiver_unit, receiver_port = key
        name = f"{driver_unit}.{driver_port} -> {receiver_unit}.{receiver_port}"
        if "error" in row:
            failures.append(f"{name}: {row['error']}")
            continue
        driver, receiver = row["driver"], row["receiver"]
        through = [f"{unit} {side['through']}" for unit, side in ((driver_unit, driver), (receiver_unit, receiver))
                   if side["through"]]
        if through:
            failures.append(f"{name}: a path runs through to another port ({', '.join(through)}), "
                            "which the port budgets cannot time")
            continue
        # An input with no timed path behind it is logic that no check
        # covers. An output with none is a constant, so its receiver's paths
        # are timed on their own.
        if receiver["delay"] is None:
            failures.append(f"{name}: no timed path behind the receiving port, so its logic is untimed")
            continue
        if driver["delay"] is None:
            lines.append(f"{name}: the driving port has no timed path (a constant)")
            continue
        checked += 1
        wire = row["period"] - driver["delay"] - receiver["delay"]
        worst = wire if worst is None else min(worst, wire)
        verdict = "ok" if wire >= args.wire_ps else "SHORT"
        lines.append(f"{name}: {driver['delay']:.1f} ps from a launch clock at {driver['latency']:.1f} ps "
                     f"({driver['bit']}), {receiver['delay']:.1f} ps to a capture clock at "
                     f"{receiver['latency']:.1f} ps ({receiver['bit']}), wire {wire:.1f} ps {verdict}")
        if wire < args.wire_ps:
            failures.append(f"{name}: {driver['delay']:.1f} + {receiver['delay']:.1f} ps leaves "
                            f"{wire:.1f} ps for the wire")
    for key in sorted(unchecked):
        driver_unit, driver_port, receiver_unit, receiver_port = key
        failures.append(f"{driver_unit}.{driver_port} -> {receiver_unit}.{receiver_port}: not timed, no layout")

    summary = [f"connections timed {checked}, worst wire margin "
               f"{'none' if worst is None else f'{worst:.1f} ps'}, required {args.wire_ps:.0f} ps, "
               f"not timed {len(unchecked)}, failures {len(failures)}"]
    text = "\n".join(lines + [""] + [f"FAIL {failure}" for failure in failures]
                     + [""] + summary) + "\n"
    if args.out:
        with open(args.out, "w") as handle:
            handle.write(text)
    print(text, end="")
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CheckError, OSError) as error:
        print(f"FAIL {error}")
        sys.exit(1)

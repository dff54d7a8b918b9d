#!/usr/bin/env python3
"""Check the port budgets of the constraints against the wiring of the slice.

Every net of fl_slice that joins a unit's output to another unit's input must leave the wire its
allowance between the sender's valid time and the receiver's arrival, and the two ends must take
their times from the same exception pair, or both from the plain budget.
"""

import argparse
import re
import sys


class CheckError(Exception):
    pass


def read_text(path):
    try:
        with open(path, encoding="utf-8") as handle:
            return handle.read()
    except OSError as error:
        raise CheckError(f"{path}: {error}") from error


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", " ", text)


def read_budgets(path):
    text = read_text(path)
    figures = {}
    for name in ("clock_period", "boundary_valid", "boundary_wire"):
        match = re.search(rf"^set {name} (\d+)$", text, re.M)
        if not match:
            raise CheckError(f"{path}: no value of {name}")
        figures[name] = int(match.group(1))
    block = re.search(r"^set boundary_exceptions \{\n(.*?)^\}", text, re.M | re.S)
    if not block:
        raise CheckError(f"{path}: no list boundary_exceptions")
    pairs = []
    for line in block.group(1).splitlines():
        if not line.strip():
            continue
        match = re.fullmatch(r"\s*\{(\w+)\.(\w+) (\w+)\.(\w+) (\d+) (\d+)\}", line)
        if not match:
            raise CheckError(f"{path}: unread exception row: {line.strip()}")
        sender, sender_port, receiver, receiver_port, valid, arrival = match.groups()
        pairs.append({"sender": (sender, sender_port), "receiver": (receiver, receiver_port),
                      "valid": int(valid), "arrival": int(arrival)})
    return figures, pairs


def port_directions(path):
    directions = {}
    for match in re.finditer(r"^\s*(input|output)\s+wire\b[^;]*?(\w+)\s*;", strip_comments(read_text(path)),
                             re.M):
        directions[match.group(2)] = match.group(1)
    if not directions:
        raise CheckError(f"{path}: no ports found")
    return directions


def connections(body):
    """Pairs of port and expression of one instance, by matching brackets."""
    result = []
    position = 0
    while True:
        match = re.compile(r"\.(\w+)\s*\(").search(body, position)
        if not match:
            return result
        depth = 1
        index = match.end()
        while depth and index < len(body):
            depth += {"(": 1, ")": -1}.get(body[index], 0)
            index += 1
        if depth:
            raise CheckError(f"unbalanced connection of port {match.group(1)}")
        result.append((match.group(1), body[match.end():index - 1]))
        position = index


def identifiers(expression, wires):
    return {name for name in re.findall(r"\b[A-Za-z_]\w*\b", expression) if name in wires}


def read_slice(slice_path, rtl_dir):
    text = strip_comments(read_text(slice_path))
    wires = set(re.findall(r"^\s*(?:input|output)?\s*wire\b[^;]*?(\w+)\s*;", text, re.M))
    slice_ports = port_directions(slice_path)
    instances = []
    pattern = re.compile(r"\b(fl_\w+)\s*#\s*\((?:[^()]|\([^()]*\))*\)\s*(u_\w+)\s*\(", re.S)
    for match in pattern.finditer(text):
        module = match.group(1)
        depth = 1
        index = match.end()
        while depth and index < len(text):
            depth += {"(": 1, ")": -1}.get(text[index], 0)
            index += 1
        instances.append((module, match.group(2), text[match.end():index - 1]))
    if not instances:
        raise CheckError(f"{slice_path}: no unit instances found")

    # drivers and readers of each net, by unit and port
    drivers = {}
    readers = {}
    for module, name, body in instances:
        directions = port_directions(f"{rtl_dir}/{module}.v")
        for port, expression in connections(body):
            if port not in directions:
                raise CheckError(f"{slice_path}: {name} connects {port}, which {module} lacks")
            table = drivers if directions[port] == "output" else readers
            for net in identifiers(expression, wires):
                table.setdefault(net, set()).add((module, port))

    # glue of the slice passes the drivers of its right side on
    for match in re.finditer(r"^\s*assign\s+(\w+)\s*=\s*([^;]*);", text, re.M):
        for net in identifiers(match.group(2), wires):
            drivers.setdefault(match.group(1), set()).update(drivers.get(net, set()))

    # ports of the slice toward fl_top count as ports of fl_top of the same name
    for port, direction in slice_ports.items():
        if port in ("clk", "rst_n") or port.startswith(("s_", "m_")):
            continue
        table = readers if direction == "output" else drivers
        table.setdefault(port, set()).add(("fl_top", port))
    return drivers, readers


def check(args):
    figures, pairs = read_budgets(args.sdc)
    drivers, readers = read_slice(args.slice, args.rtl)
    by_end = {}
    for pair in pairs:
        by_end.setdefault(("output",) + pair["sender"], []).append(pair)
        by_end.setdefault(("input",) + pair["receiver"], []).append(pair)

    faults = []
    crossings = 0
    used = set()
    for net in sorted(set(drivers) & set(readers)):
        for sender in sorted(drivers[net]):
            for receiver in sorted(readers[net]):
                if sender[0] == receiver[0]:
                    continue
                crossings += 1
                match = [pair for pair in pairs if pair["sender"] == sender and pair["receiver"] == receiver]
                sender_rows = by_end.get(("output",) + sender, [])
                receiver_rows = by_end.get(("input",) + receiver, [])
                if match:
                    pair = match[0]
                    used.add(id(pair))
                    valid = min(row["valid"] for row in sender_rows)
                    arrival = max(row["arrival"] for row in receiver_rows)
                elif sender_rows or receiver_rows:
                    faults.append(f"{net}: {sender[0]}.{sender[1]} -> {receiver[0]}.{receiver[1]} has a pair "
                                  f"at one end only")
                    continue
                else:
                    valid = figures["boundary_valid"]
                    arrival = valid + figures["boundary_wire"]
                if arrival - valid < figures["boundary_wire"]:
                    faults.append(f"{net}: {sender[0]}.{sender[1]} valid at {valid} ps reaches "
                                  f"{receiver[0]}.{receiver[1]} at {arrival} ps, less than the wire")
    for pair in pairs:
        if id(pair) not in used:
            faults.append(f"pair {pair['sender'][0]}.{pair['sender'][1]} -> {pair['receiver'][0]}."
                          f"{pair['receiver'][1]} joins no net of the slice")
    if crossings == 0:
        raise CheckError(f"{args.slice}: no net between units found")
    print(f"unit borders: {crossings} crossings of the slice, {len(pairs)} exception pairs")
    for fault in faults:
        print(f"unit borders FAILED: {fault}")
    return 1 if faults else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--slice", required=True, help="the slice's RTL")
    parser.add_argument("--rtl", required=True, help="folder of the unit modules")
    args = parser.parse_args()
    try:
        return check(args)
    except CheckError as error:
        print(f"unit borders: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())

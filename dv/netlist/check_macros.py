#!/usr/bin/env python3
"""Compare the ports of the behavioural macro models with the platform's LEF and liberty views."""

import argparse
import re
import sys
from pathlib import Path


def model_ports(path):
    text = Path(path).read_text()
    module = re.search(r"\bmodule\s+(\w+)", text).group(1)
    ports = {}
    for direction, msb, lsb, name in re.findall(
        r"\b(input|output)\s+(?:wire|reg|logic)?\s*(?:\[\s*(\d+)\s*:\s*(\d+)\s*\])?\s*(\w+)", text
    ):
        width = abs(int(msb) - int(lsb)) + 1 if msb else 1
        ports[name] = (direction, width)
    return module, ports


def liberty_ports(path, cell):
    text = Path(path).read_text()
    widths = {name: int(width) for name, width in re.findall(r"type\s*\((\w+)\)\s*{[^}]*?bit_width\s*:\s*(\d+)", text)}
    start = text.find(f"cell({cell})")
    if start < 0:
        start = text.find(f"cell ({cell})")
    if start < 0:
        raise ValueError(f"{path}: no cell {cell}")
    body = text[start:]
    ports = {}
    for kind, name in re.findall(r"\b(pin|bus)\s*\(\s*(\w+)\s*\)\s*{", body):
        block = body[body.find(f"{kind}({name})") :] if f"{kind}({name})" in body else body
        direction = re.search(r"direction\s*:\s*(\w+)", block).group(1)
        width = 1
        if kind == "bus":
            bus_type = re.search(r"bus_type\s*:\s*(\w+)", block).group(1)
            width = widths[bus_type]
        ports[name] = (direction, width)
    return ports


def lef_ports(path, cell):
    text = Path(path).read_text()
    start = text.find(f"MACRO {cell}")
    if start < 0:
        raise ValueError(f"{path}: no macro {cell}")
    ports = {}
    for name, index, block in re.findall(r"PIN\s+(\w+)(\[\d+\])?(.*?)\bEND\s+\1", text[start:], re.S):
        if re.search(r"USE\s+(POWER|GROUND)", block):
            continue
        direction = re.search(r"DIRECTION\s+(\w+)", block).group(1).lower()
        previous = ports.get(name, (direction, 0))
        ports[name] = (direction, previous[1] + 1)
    return ports


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--platform", required=True)
    parser.add_argument("models", nargs="+")
    args = parser.parse_args()

    failures = 0
    for model in args.models:
        cell, ports = model_ports(model)
        views = {
            "liberty": liberty_ports(Path(args.platform) / "lib" / "NLDM" / f"{cell}.lib", cell),
            "LEF": lef_ports(Path(args.platform) / "lef" / f"{cell}.lef", cell),
        }
        for view, expected in views.items():
            if not ports or expected != ports:
                print(f"FAIL {cell}: model ports {sorted(ports.items())} differ from {view} {sorted(expected.items())}")
                failures += 1
        if all(expected == ports for expected in views.values()) and ports:
            print(f"PASS {cell}: {len(ports)} ports match the liberty and LEF views")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

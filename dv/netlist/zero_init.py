#!/usr/bin/env python3
"""Copy the platform's cell models with every sequential UDP starting at 0 instead of X."""
import argparse
import pathlib
import re
import sys


def zero_udps(text):
    def patch(match):
        block = match.group(0)
        if "reg q;" not in block:
            return block
        return block.replace("\ttable", "\tinitial q = 1'b0;\n\n\ttable", 1)

    return re.sub(r"primitive .*?endprimitive", patch, text, flags=re.S)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("models", nargs="+")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    patched = 0
    for model in args.models:
        text = pathlib.Path(model).read_text()
        changed = zero_udps(text)
        patched += changed.count("initial q = 1'b0;")
        (out / pathlib.Path(model).name).write_text(changed)
    if patched == 0:
        sys.exit("zero_init: no sequential primitive found in the cell models")
    print(f"zero_init: {patched} sequential primitives start at 0 in {out}")


if __name__ == "__main__":
    main()

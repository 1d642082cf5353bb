#!/usr/bin/env python3
# =============================================================================
# block.py : reads a block's data file, dv/<block>.toml
# =============================================================================

import sys
import tomllib
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]


def names():
    return sorted(path.stem for path in (ROOT / "dv").glob("*.toml"))


def load(block):
    path = ROOT / "dv" / f"{block}.toml"
    if not path.is_file():
        raise SystemExit(f"unknown block {block}: no {path.relative_to(ROOT)} (blocks: {', '.join(names())})")
    with path.open("rb") as handle:
        return tomllib.load(handle)


def get(data, key):
    value = data
    for part in key.split("."):
        if not isinstance(value, dict) or part not in value:
            raise SystemExit(f"no key {key} in the block's data file")
        value = value[part]
    return value


def text(value):
    if isinstance(value, bool):
        return "1" if value else "0"
    if isinstance(value, dict):
        return " ".join(f"{key}:{item}" for key, item in value.items())
    if isinstance(value, list):
        return " ".join(text(item) for item in value)
    return str(value)


# =============================================================================
# Command line
# =============================================================================
# block.py BLOCK KEY prints a value, a list one item per line. With FIELDS
# it prints a list of tables one per line, fields split by '|', and a field
# a table lacks comes from the top level of the file, or is empty.

def main():
    if len(sys.argv) < 3:
        raise SystemExit("usage: block.py BLOCK KEY [FIELD ...]")
    block, key, fields = sys.argv[1], sys.argv[2], sys.argv[3:]
    data = load(block)
    value = get(data, key)
    if fields:
        for entry in value:
            print("|".join(text(entry.get(field, data.get(field, ""))) for field in fields))
    elif isinstance(value, list):
        for item in value:
            print(text(item))
    else:
        print(text(value))
    return 0


if __name__ == "__main__":
    sys.exit(main())

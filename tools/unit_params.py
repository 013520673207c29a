"""Print the parameter values that jnp_top gives a unit, one NAME=VALUE a line."""

import argparse
import re
import sys

INSTANCE = re.compile(r"^\s*(jnp_\w+)\s*(#\s*\((.*?)\))?\s*(u_\w+)\s*\(", re.S | re.M)
OVERRIDE = re.compile(r"\.(\w+)\s*\(([^()]*)\)")
DEFAULT = re.compile(r"parameter\s+[^=;]*?\b(\w+)\s*=\s*([^,)\n]+)")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True, help="the source of jnp_top")
    parser.add_argument("--unit", required=True)
    parser.add_argument("--instance-of", help="take the overrides of this module's instance")
    args = parser.parse_args()

    with open(args.top, encoding="utf-8") as source:
        text = source.read()
    header = text[: text.find(");")]
    defaults = {name: value.strip() for name, value in DEFAULT.findall(header)}

    module = args.instance_of or args.unit
    found = [match for match in INSTANCE.finditer(text) if match.group(1) == module]
    if not found:
        sys.exit(f"error: jnp_top has no instance of {module}")

    # A value that names a parameter of jnp_top takes that parameter's default.
    for name, value in OVERRIDE.findall(found[0].group(3) or ""):
        value = value.strip()
        print(f"{name}={defaults.get(value, value)}")


if __name__ == "__main__":
    main()

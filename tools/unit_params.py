"""Print the parameter values that jnp_top gives a unit, one NAME=VALUE a line, or its modules."""

import argparse
import pathlib
import re
import sys

INSTANCE = re.compile(r"^\s*(jnp_\w+)\s*(#\s*\((.*?)\))?\s*(u_\w+)\s*\(", re.S | re.M)
ANY_INSTANCE = re.compile(r"^\s*(jnp_\w+)\s*(?:#\s*\(.*?\))?\s*(\w+)\s*(?:\[[^\]]*\]\s*)?\(", re.S | re.M)
INTERFACE = re.compile(r"^\s*interface\s+(\w+)", re.M)
OVERRIDE = re.compile(r"\.(\w+)\s*\(([^()]*)\)")
DEFAULT = re.compile(r"parameter\s+[^=;]*?\b(\w+)\s*=\s*([^,)\n]+)")


def modules(text, rtl):
    """Every module with an instance in the top, without the interfaces declared under rtl."""
    interfaces = set()
    for path in pathlib.Path(rtl).rglob("*.sv"):
        interfaces.update(INTERFACE.findall(path.read_text(encoding="utf-8")))
    if not interfaces:
        sys.exit(f"error: no interface is declared under {rtl}")
    names = sorted({match.group(1) for match in ANY_INSTANCE.finditer(text)} - interfaces)
    if not names:
        sys.exit("error: jnp_top has no instance of a module")
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True, help="the source of jnp_top")
    choice = parser.add_mutually_exclusive_group(required=True)
    choice.add_argument("--unit")
    choice.add_argument("--modules", metavar="RTL", help="list the modules but the interfaces under RTL")
    parser.add_argument("--instance-of", help="take the overrides of this module's instance")
    args = parser.parse_args()

    with open(args.top, encoding="utf-8") as source:
        text = source.read()

    if args.modules:
        print("\n".join(modules(text, args.modules)))
        return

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

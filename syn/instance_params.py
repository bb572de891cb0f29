#!/usr/bin/env python3
"""Header parameters of a module's first instance in the elaborated top, as NAME=VALUE words."""

import argparse
import json
import shutil
import subprocess
import sys


def fail(message):
    print(f"instance_params: {message}", file=sys.stderr)
    sys.exit(1)


def name_value(word):
    name, equals, value = word.partition("=")
    if not name or not equals or not value:
        raise argparse.ArgumentTypeError(f"expected NAME=VALUE, got '{word}'")
    return name, value


def elaborate(args):
    if shutil.which(args.elaborator) is None:
        fail(f"no elaborator '{args.elaborator}' on the PATH")
    command = [args.elaborator, "-q", "--top", args.top, "-F", args.list]
    command += [f"-G{name}={value}" for name, value in args.top_params]
    command += [f"-D{define}" for define in args.define]
    # The RAM macros are library cells with no Verilog source
    command += ["--ignore-unknown-modules", "--ast-json", "-"]
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        sys.stderr.write(result.stderr)
        fail(f"elaboration of {args.top} failed (exit {result.returncode})")
    try:
        return json.loads(result.stdout)
    except json.JSONDecodeError as error:
        fail(f"unreadable elaboration output: {error}")


def first_instances(design):
    """Path and body of the first instance of each module.

    An instance whose parameters match an earlier one refers to that body by
    its address instead of repeating it.
    """
    bodies = {}
    first = {}

    def visit(node, path):
        if isinstance(node, list):
            for item in node:
                visit(item, path)
            return
        if not isinstance(node, dict):
            return
        kind = node.get("kind")
        if kind == "Instance":
            body = node.get("body")
            if isinstance(body, dict):
                bodies[str(body.get("addr"))] = body
            else:
                body = bodies.get(str(body).split()[0])
                if body is None:
                    fail(f"instance {path}.{node.get('name')} refers to a body not seen before")
            path = f"{path}.{node.get('name')}" if path else node.get("name")
            first.setdefault(body.get("name"), (path, body))
            visit(body.get("members", []), path)
            return
        if kind in ("GenerateBlock", "GenerateBlockArray"):
            if node.get("isUninstantiated"):
                return
            if node.get("branchKind") == "LoopIteration":
                path = f"{path}[{node.get('constructIndex')}]"
            elif node.get("name"):
                path = f"{path}.{node['name']}"
        for key, value in node.items():
            if key != "body":
                visit(value, path)

    visit(design.get("design", design), "")
    return first


def header_params(module, body):
    params = []
    for member in body.get("members", []):
        if member.get("kind") != "Parameter" or not member.get("isPort") or member.get("isLocal"):
            continue
        if member.get("type") != "integer":
            fail(f"{module}.{member.get('name')} is of type {member.get('type')}, not integer")
        params.append((member["name"], member["value"]))
    return params


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("modules", nargs="+", metavar="MODULE")
    parser.add_argument("--top", required=True)
    parser.add_argument("--list", required=True, help="file list of the RTL")
    parser.add_argument("-G", dest="top_params", type=name_value, action="append", default=[],
                        metavar="NAME=VALUE", help="parameter of the top")
    parser.add_argument("-D", dest="define", action="append", default=[], metavar="NAME")
    parser.add_argument("--set", dest="replace", type=name_value, action="append", default=[],
                        metavar="NAME=VALUE", help="value that replaces the instance's")
    parser.add_argument("--names", action="store_true",
                        help="print each module and its instance path ahead of its words")
    parser.add_argument("--elaborator", default="slang")
    args = parser.parse_args()

    first = first_instances(elaborate(args))
    if args.top not in first:
        fail(f"no top {args.top} in the elaborated design")
    top_params = dict(header_params(args.top, first[args.top][1]))
    for name, value in args.top_params:
        if top_params.get(name) != value:
            fail(f"{args.top} has {name}={top_params.get(name, 'nothing')} where {value} was given")

    lines = []
    for module in args.modules:
        if module not in first:
            fail(f"no instance of {module} in {args.top} "
                 f"({' '.join(f'{name}={value}' for name, value in args.top_params)})")
        path, body = first[module]
        params = dict(header_params(module, body))
        for name, value in args.replace:
            if name not in params:
                fail(f"{module} has no parameter {name} to set")
            params[name] = value
        words = " ".join(f"{name}={value}" for name, value in params.items())
        lines.append(f"{module} {path} {words}".rstrip() if args.names else words)
    print("\n".join(lines))


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Cut one kept module out of a hierarchical gate netlist for a proof of its
own, and check that the proofs of the parts cover the whole netlist."""

import argparse
import hashlib
import json
import re
import sys

MODULE_RE = re.compile(r"^module\s+(\S+?)\s*\(", re.M)
INSTANCE_RE = re.compile(r"^\s*(\S+)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(", re.M)
BOX_NOTE_RE = re.compile(r"^//\s*(\S+):\s*(\S+)\s*#\((.*)\)\s*$", re.M)
PARAM_RE = re.compile(r"\.(\w+)\(\s*(?:\d+)?'?[sS]?([hdbo])?([0-9a-fA-F_]+)\s*\)")
RADIX = {"h": 16, "d": 10, "b": 2, "o": 8, None: 10}


def split_modules(text):
    modules = {}
    for match in MODULE_RE.finditer(text):
        name = match.group(1)
        end = text.find("endmodule", match.start())
        if end < 0:
            sys.exit(f"module {name} has no endmodule")
        modules[name] = text[match.start():end + len("endmodule")] + "\n"
    return modules


def plain(name):
    return name[1:] if name.startswith("\\") else name


def instances(body, names):
    """Instances of the given module names in a module body, by instance name."""
    found = {}
    for match in INSTANCE_RE.finditer(body):
        module, instance = match.group(1), plain(match.group(2))
        if module in names:
            found[instance] = module
    return found


def box_params(boxes_text):
    """Module and parameters of each box that the reference named by its parameters."""
    notes = {}
    for box, module, params in BOX_NOTE_RE.findall(boxes_text):
        values = {name: int(digits.replace("_", ""), RADIX[radix])
                  for name, radix, digits in PARAM_RE.findall(params)}
        notes[box] = {"rtl": module, "params": values}
    return notes


def parse_params(text):
    values = {}
    for item in filter(None, text.split(",")):
        name, value = item.split("=")
        values[name] = int(value, 0)
    return values


def cut(args):
    with open(args.netlist) as handle:
        modules = split_modules(handle.read())
    if args.top not in modules:
        sys.exit(f"no module {args.top} in {args.netlist}")

    # Walk the path down the kept modules
    module = args.top
    if args.path != ".":
        for level in args.path.split("/"):
            children = instances(modules[module], modules)
            if level not in children:
                sys.exit(f"no kept instance {level} in {module}")
            module = children[level]

    # Box names of the reference, by instance
    with open(args.boxes) as handle:
        boxes_text = handle.read()
    box_names = set(MODULE_RE.findall(boxes_text))
    notes = box_params(boxes_text)
    with open(args.reference) as handle:
        reference_boxes = instances(handle.read(), box_names)

    body = modules[module]
    digest = hashlib.sha256(body.encode()).hexdigest()
    children = instances(body, modules)
    for instance, child in children.items():
        if instance not in reference_boxes:
            sys.exit(f"kept instance {instance} ({child}) of {module} is no box of the reference")
    for instance, box in reference_boxes.items():
        if instance not in children and box in modules:
            sys.exit(f"box {instance} ({box}) of the reference is no kept instance of {module}")

    def rename(match):
        old, instance = match.group(1), plain(match.group(2))
        if old in modules and instance in children:
            return match.group(0).replace(old, reference_boxes[instance], 1)
        return match.group(0)

    body = INSTANCE_RE.sub(rename, body)
    body = MODULE_RE.sub(lambda m: m.group(0).replace(m.group(1), args.name, 1), body, count=1)
    with open(args.output, "w") as handle:
        handle.write(body)

    # What this proof takes for granted below it
    record = {"path": args.path, "module": module, "sha256": digest, "rtl": args.name,
              "params": parse_params(args.params), "children": []}
    for instance, child in sorted(children.items()):
        box = reference_boxes[instance]
        note = notes.get(box, {"rtl": box, "params": {}})
        record["children"].append({"instance": instance, "module": child, **note})
    with open(args.record, "w") as handle:
        json.dump(record, handle, indent=1)
    print(f"{args.path}: module {module} as {args.name}, {len(children)} kept instances as boxes")


def cover(args):
    """Every kept module that a proved part holds must be proved itself, with the same parameters."""
    with open(args.netlist) as handle:
        modules = split_modules(handle.read())
    proved = {}
    top = None
    for path in args.records:
        with open(path) as handle:
            record = json.load(handle)
        body = modules.get(record["module"], "")
        if hashlib.sha256(body.encode()).hexdigest() != record["sha256"]:
            sys.exit(f"cover: {record['module']} of {path} is not the module of {args.netlist}")
        proved[(record["module"], record["rtl"], json.dumps(record["params"], sort_keys=True))] = record
        if record["path"] == ".":
            top = record
    if top is None or top["module"] != args.top:
        sys.exit(f"cover: no record of the top {args.top}")
    missing = 0
    for record in proved.values():
        for child in record["children"]:
            key = (child["module"], child["rtl"], json.dumps(child["params"], sort_keys=True))
            if key not in proved:
                print(f"cover: {record['module']}/{child['instance']} ({child['module']} as {child['rtl']} "
                      f"{child['params']}) has no proof")
                missing += 1
    if missing:
        sys.exit(1)
    print(f"cover: {len(proved)} parts, every kept module below {top['module']} proved")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    part = commands.add_parser("cut", help="write one module with its kept modules as the reference's boxes")
    part.add_argument("netlist")
    part.add_argument("path", help="instance path from the top, levels joined by '/', or '.' for the top")
    part.add_argument("--top", required=True, help="top module of the netlist")
    part.add_argument("--boxes", required=True, help="box declarations of the reference")
    part.add_argument("--reference", required=True, help="reference netlist that instantiates the boxes")
    part.add_argument("--name", required=True, help="module of the RTL, also the name written")
    part.add_argument("--params", default="", help="parameters of the RTL module, as A=1,B=2")
    part.add_argument("--record", required=True, help="JSON record of the part and its boxes")
    part.add_argument("-o", "--output", required=True)
    check = commands.add_parser("cover", help="check the records of the proved parts")
    check.add_argument("netlist")
    check.add_argument("--top", required=True, help="top module of the netlist")
    check.add_argument("records", nargs="+")
    args = parser.parse_args()
    cut(args) if args.command == "cut" else cover(args)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Stand-ins that put the netlists of units built alone into the synthesis of a
whole build: the list of unit runs, the wrappers and netlists, and the check
that each unit's cells came through the whole run."""

import argparse
import re
import sys
from collections import Counter
from pathlib import Path

BOX_NOTE_RE = re.compile(r"^//\s*(\S+):\s*(\S+)\s*#\((.*)\)\s*$", re.M)
BOX_MODULE_RE = re.compile(r"^module\s+(\S+?)\s*\(", re.M)
VALUE_RE = re.compile(r"\.(\w+)\(([^()]*)\)")
LITERAL_RE = re.compile(r"^(-)?\s*(?:(\d+)?'[sS]?([hHdDbBoO]))?([0-9a-fA-F_]+)$")
RADIX = {"h": 16, "d": 10, "b": 2, "o": 8}
NETLIST_MODULE_RE = re.compile(r"^module\s+(\S+?)\s*\(", re.M)
CELL_RE = re.compile(r"^  (\S+) (?:#\(.*?\) )?(\\\S+|[A-Za-z_][\w$]*) +\($", re.M)
NET_SUFFIX = "__net"
PLAIN_TYPES = {"logic", "wire", "bit", "reg", "signed", "unsigned"}


def literal(text):
    """Value of an integer literal, or None."""
    match = LITERAL_RE.match(text.strip())
    if not match:
        return None
    sign, _, radix, digits = match.groups()
    try:
        value = int(digits.replace("_", ""), RADIX[radix.lower()] if radix else 10)
    except ValueError:
        return None
    return -value if sign else value


def read_list(path):
    """Words of a file list, nested lists expanded, comments dropped."""
    words = []
    for line in Path(path).read_text().splitlines():
        line = line.split("//", 1)[0]
        for word in line.split():
            if word == "-f":
                continue
            words += read_list(word) if word.endswith(".f") else [word]
    return words


# ---------------------------------------------------------------------------
# Unit runs of a build

def unit_runs(boxes_path, keep):
    """One run for each kept module and set of parameters that the build elaborates."""
    text = Path(boxes_path).read_text()
    notes = {}
    for box, module, params in BOX_NOTE_RE.findall(text):
        values = {}
        for item in split_top(params):
            match = VALUE_RE.fullmatch(item)
            setting = literal(match.group(2)) if match else None
            if setting is None:
                sys.exit(f"{box}: unparsed parameter value {item}")
            values[match.group(1)] = setting
        notes[box] = (module, values)
    runs, seen = [], set()
    for box in BOX_MODULE_RE.findall(text):
        module, params = notes.get(box, (box, {}))
        if module not in keep:
            continue
        seen.add(module)
        name = module + "".join(f"-{key}{params[key]}" for key in sorted(params))
        runs.append((name, module, params))
    missing = sorted(set(keep) - seen)
    if missing:
        sys.exit("kept modules that the build does not hold: " + " ".join(missing))
    return sorted(runs)


def write_runs(args):
    for name, module, params in unit_runs(args.boxes, args.keep):
        print(name, module, *(f"{key}={params[key]}" for key in sorted(params)))


def read_runs(path):
    runs = []
    for line in Path(path).read_text().splitlines():
        name, module, *params = line.split()
        runs.append((name, module, dict((p.split("=")[0], int(p.split("=")[1])) for p in params)))
    return runs


# ---------------------------------------------------------------------------
# RTL headers

def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def closing(text, start):
    """Index of the parenthesis that closes the one at start."""
    depth = 0
    for index in range(start, len(text)):
        depth += text[index] == "("
        depth -= text[index] == ")"
        if depth == 0:
            return index
    raise ValueError("unbalanced parentheses")


def split_top(text):
    parts, depth, start = [], 0, 0
    for index, char in enumerate(text):
        depth += char in "([{"
        depth -= char in ")]}"
        if char == "," and depth == 0:
            parts.append(text[start:index])
            start = index + 1
    parts.append(text[start:])
    return [part.strip() for part in parts if part.strip()]


def rtl_header(path, module):
    """Header text of a module up to its port list's end, its parameters and its ports."""
    source = Path(path).read_text()
    match = re.search(r"^module\s+" + module + r"\b", source, re.M)
    if not match:
        sys.exit(f"{path} does not define {module}")
    text = strip_comments(source[match.start():])
    position = len(re.match(r"module\s+\w+(\s+import\s+[\w:*,\s]+;)*\s*", text).group(0))
    params = {}
    if text[position] == "#":
        open_paren = text.index("(", position)
        end = closing(text, open_paren)
        for item in split_top(text[open_paren + 1:end]):
            found = re.match(r"(parameter|localparam)\b.*?(\w+)\s*=\s*(.+)$", item, re.S)
            if not found:
                sys.exit(f"{module}: unparsed parameter: {item}")
            if found.group(1) == "parameter":
                params[found.group(2)] = literal(found.group(3))
        position = end + 1
    open_paren = text.index("(", position)
    end = closing(text, open_paren)
    ports = []
    for item in split_top(text[open_paren + 1:end]):
        found = re.match(r"(input|output)\b(.*?)(\w+)\s*((?:\[[^\]]+\]\s*)*)$", item, re.S)
        if not found:
            sys.exit(f"{module}: unparsed port: {item}")
        direction, kind, name, unpacked = found.groups()
        dims = re.findall(r"\[([^\]]+)\]", unpacked)
        if len(dims) > 1 or (dims and ":" in dims[0]):
            sys.exit(f"{module}: port {name} has unpacked dimensions other than [N]")
        named = re.match(r"\s*(?:var\s+)?([A-Za-z_]\w*(?:::\w+)?)\s*$", kind)
        named_type = named.group(1) if named and named.group(1) not in PLAIN_TYPES else None
        ports.append((direction, name, dims[0].strip() if dims else None, named_type))
    return text[:end + 1] + ";", params, ports


# ---------------------------------------------------------------------------
# Wrappers and netlists

def module_source(words, module):
    for word in words:
        if word.endswith((".sv", ".v")) and re.search(r"^module\s+" + module + r"\b", Path(word).read_text(), re.M):
            return word
    sys.exit(f"no source defines {module}")


def renamed(netlist, suffix):
    """Netlist text with each module it defines renamed, and the names."""
    text = Path(netlist).read_text()
    names = NETLIST_MODULE_RE.findall(text)
    pattern = re.compile(r"^(module |  )(" + "|".join(map(re.escape, names)) + r")([ (])", re.M)
    return pattern.sub(lambda m: m.group(1) + m.group(2) + suffix + m.group(3), text), names


def wrapper(header, params, ports, module, variants):
    """A module with the RTL's name, parameters and ports that instantiates the netlist of its parameters."""
    lines = [header, ""]
    arrays = [(direction, name, size) for direction, name, size, _ in ports if size]
    typed = [(name, kind) for direction, name, size, kind in ports if direction == "output" and kind and not size]
    if arrays:
        lines.append("  // Unpacked ports as the netlist flattens them, element 0 in the top bits")
        for direction, name, size in arrays:
            lines.append(f"  logic [({size})*$bits({name}[0])-1:0] {name}_bits;")
        lines.append("")
        for direction, name, size in arrays:
            lines.append(f"  for (genvar i = 0; i < ({size}); i++) begin : g_{name}")
            width = f"$bits({name}[0])"
            if direction == "input":
                lines.append(f"    assign {name}_bits[(({size})-1-i)*{width}+:{width}] = {name}[i];")
            else:
                lines.append(f"    assign {name}[i] = {name}_bits[(({size})-1-i)*{width}+:{width}];")
            lines.append("  end")
        lines.append("")
    if typed:
        lines.append("  // Typed outputs take the netlist's bits by a cast")
        for name, kind in typed:
            lines.append(f"  logic [$bits({name})-1:0] {name}_bits;")
            lines.append(f"  assign {name} = {kind}'({name}_bits);")
        lines.append("")
    bits = {name for _, name, _ in arrays} | {name for name, _ in typed}
    keyword = "if"
    for net_module, values in variants:
        settings = []
        for name, default in params.items():
            setting = values.get(name, default)
            if setting is None:
                sys.exit(f"{module}: parameter {name} has no value given and no plain default")
            settings.append(f"{name} == {setting}")
        condition = " && ".join(settings) or "1"
        lines.append(f"  {keyword} ({condition}) begin : g_net")
        lines.append(f"    {net_module} u_net (")
        connections = [f"        .{name}({name + '_bits' if name in bits else name})" for _, name, _, _ in ports]
        lines.append(",\n".join(connections))
        lines.append("    );")
        keyword = "end else if"
    lines.append("  end else begin : g_net")
    lines.append(f'    $error("{module}: no netlist was built for these parameters");')
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def write_wrappers(args):
    runs = read_runs(args.runs)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    words = read_list(args.files)
    by_module = {}
    keep = []
    for index, (name, module, values) in enumerate(runs):
        suffix = f"{NET_SUFFIX}{sum(1 for run in runs[:index + 1] if run[1] == module)}"
        text, names = renamed(Path(args.units) / name / f"{module}.v", suffix)
        if module not in names:
            sys.exit(f"{name}: the netlist has no module {module}")
        (out / f"{module}{suffix}.v").write_text(f"// {module} built alone as {name}, renamed for the build\n" + text)
        keep += [netlist_name + suffix for netlist_name in names]
        by_module.setdefault(module, []).append((module + suffix, values, out / f"{module}{suffix}.v"))
    sources = {}
    for module, variants in by_module.items():
        path = module_source(words, module)
        header, params, ports = rtl_header(path, module)
        (out / f"{module}.sv").write_text(
            f"// Stand-in for {path} with the netlists built alone\n\n"
            + wrapper(header, params, ports, module, [(net, values) for net, values, _ in variants]))
        sources[path] = str(out / f"{module}.sv")
    listed = [sources.get(word, word) for word in words]
    listed += [str(path) for variants in by_module.values() for _, _, path in variants]
    (out / "files.f").write_text("// Generated by syn/unit_wrappers.py wrap\n" + "\n".join(listed) + "\n")
    (out / "keep.txt").write_text(" ".join(keep) + "\n")


# ---------------------------------------------------------------------------
# Cells of each unit, alone and in the whole netlist

def cell_counts(path):
    """Cell types by module, for each module that the netlist defines."""
    text = Path(path).read_text()
    counts = {}
    starts = [(m.group(1), m.start()) for m in NETLIST_MODULE_RE.finditer(text)]
    for index, (name, start) in enumerate(starts):
        end = starts[index + 1][1] if index + 1 < len(starts) else len(text)
        body = text[start:end]
        counts[name] = Counter(match.group(1) for match in CELL_RE.finditer(body))
    return counts


def compare(args):
    runs = read_runs(args.runs)
    whole = cell_counts(args.netlist)
    allowed = re.compile(args.allow) if args.allow else None
    failed = False
    rows = []
    seen = Counter()
    for name, module, _ in runs:
        seen[module] += 1
        suffix = f"{NET_SUFFIX}{seen[module]}"
        alone = cell_counts(Path(args.units) / name / f"{module}.v")
        for netlist_name in alone:
            alone[netlist_name] = Counter({(cell + suffix if cell in alone else cell): count
                                           for cell, count in alone[netlist_name].items()})
        for netlist_name, cells in alone.items():
            inside = whole.get(netlist_name + suffix)
            if inside is None:
                rows.append((netlist_name + suffix, sum(cells.values()), "-", "missing from the whole netlist"))
                failed = True
                continue
            changes = []
            for cell in sorted(set(cells) | set(inside)):
                delta = inside[cell] - cells[cell]
                if delta:
                    changes.append((cell, delta))
            bad = [(cell, delta) for cell, delta in changes if not (allowed and allowed.match(cell))]
            failed |= bool(bad)
            text = " ".join(f"{cell} {delta:+d}" for cell, delta in changes) or "same"
            rows.append((netlist_name + suffix, sum(cells.values()), sum(inside.values()),
                         ("differs: " if bad else "allowed: " if changes else "") + text))
    with open(args.out, "w") as report:
        report.write("module\tcells alone\tcells in build\tresult\n")
        for row in rows:
            report.write("\t".join(map(str, row)) + "\n")
    for row in rows:
        print(f"{row[0]:<40} {row[1]:>8} {row[2]:>8}  {row[3]}")
    if failed:
        sys.exit("unit cells differ between their own runs and the whole build")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    runs = commands.add_parser("runs", help="list the unit runs of a build from the reference's box notes")
    runs.add_argument("boxes")
    runs.add_argument("keep", nargs="+")
    wrap = commands.add_parser("wrap", help="write wrappers, renamed netlists, the file list and the keep list")
    wrap.add_argument("--runs", required=True)
    wrap.add_argument("--units", required=True, help="folder of the unit runs")
    wrap.add_argument("--files", required=True, help="file list of the build")
    wrap.add_argument("--out", required=True)
    check = commands.add_parser("compare", help="compare each unit's cells alone and in the whole netlist")
    check.add_argument("--runs", required=True)
    check.add_argument("--units", required=True)
    check.add_argument("--netlist", required=True)
    check.add_argument("--allow", default="", help="cell types whose counts may differ (regular expression)")
    check.add_argument("--out", required=True)
    args = parser.parse_args()
    {"runs": write_runs, "wrap": write_wrappers, "compare": compare}[args.command](args)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Check that the unit layouts cover every unit run of the layout build, each
with the parameters that the build gives it."""

import argparse
import sys

from unit_wrappers import literal, module_source, read_list, read_runs, rtl_header


def defaults(words, module):
    _, params, _ = rtl_header(module_source(words, module), module)
    return params


def settings(words):
    """The -G values of a file list."""
    found = {}
    for word in words:
        if word.startswith("-G"):
            name, value = word[2:].split("=", 1)
            found[name] = literal(value)
    return found


def apply(params, changes, where):
    for name, value in changes.items():
        if name not in params:
            sys.exit(f"{where} sets {name}, which the module does not have")
        params[name] = value
    return params


def layout_unit(text):
    """NAME:MODULE:FILELIST:PARAMS, the parameters as NAME=VALUE words joined by commas."""
    name, module, filelist, words = text.split(":", 3)
    changes = {}
    for word in filter(None, words.split(",")):
        key, value = word.split("=", 1)
        changes[key] = literal(value)
    words = read_list(filelist)
    params = defaults(words, module)
    apply(params, settings(words), filelist)
    apply(params, changes, f"the parameters of {name}")
    return name, module, params


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("runs", help="unit runs of the layout build, as unit_wrappers.py runs writes them")
    parser.add_argument("--files", required=True, help="file list of the units' sources")
    parser.add_argument("--unit", action="append", default=[], type=layout_unit,
                        help="a layout unit as NAME:MODULE:FILELIST:PARAMS")
    args = parser.parse_args()

    words = [word for word in read_list(args.files) if not word.startswith("-G")]
    used = set()
    missing = 0
    for run, module, changes in read_runs(args.runs):
        params = apply(defaults(words, module), changes, run)
        units = [name for name, unit_module, unit_params in args.unit
                 if unit_module == module and unit_params == params]
        used.update(units)
        if units:
            print(f"{run:<64} {' '.join(units)}")
        else:
            print(f"{run:<64} not laid out")
            missing += 1

    spare = [name for name, _, _ in args.unit if name not in used]
    for name in spare:
        print(f"{name}: laid out with parameters that the layout build does not use")
    if missing or spare:
        sys.exit("the unit layouts do not match the units of the layout build")


if __name__ == "__main__":
    main()

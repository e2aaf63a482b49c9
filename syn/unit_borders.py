#!/usr/bin/env python3
"""Logic depth of the signals between kept units: unit_borders.py NETLIST TOP LIBERTY.. [--sdc FILE]"""

import fnmatch
import gzip
import os
import re
import sys
from collections import defaultdict

NAME = r'(?:\\\S+|[A-Za-z_][\w$]*)'
ITEM = re.compile(r"\s*(?:(\d+)'[bBhHdD]([0-9a-fA-FxXzZ_]+)|(" + NAME + r")\s*(?:\[(\d+)(?::(\d+))?\])?)\s*")


def read_liberty(paths):
    """Direction of each pin, and whether the cell holds state, by cell name."""
    pins, state = {}, set()
    for path in paths:
        opener = gzip.open if path.endswith('.gz') else open
        cell = pin = None
        with opener(path, 'rt') as lib:
            for line in lib:
                word = line.strip()
                if word.startswith('cell ('):
                    cell = word[6:word.index(')')].strip('"')
                    pins[cell] = {}
                elif word.startswith('pin (') and cell:
                    pin = word[5:word.index(')')].strip('"')
                elif word.startswith('direction') and cell and pin:
                    pins[cell][pin] = word.split(':')[1].strip(' ;')
                elif word.startswith(('ff (', 'latch (')) and cell:
                    state.add(cell)
    return pins, state


def statements(path):
    """Module name and its statements, one module at a time."""
    module, body, text = None, [], []
    with open(path) as netlist:
        for line in netlist:
            line = line.strip()
            if not line or line.startswith('/*'):
                continue
            if line == 'endmodule':
                yield module, body
                module, body = None, []
                continue
            text.append(line)
            if line.endswith(';'):
                statement = ' '.join(text)
                text = []
                if statement.startswith('module '):
                    module = statement.split()[1].split('(')[0]
                else:
                    body.append(statement)


def bits(expr, widths):
    """Bit names of an expression, most significant first; None for a constant bit."""
    expr = expr.strip()
    if expr.startswith('{'):
        expr = expr[1:-1]
    out = []
    for part in split_top(expr):
        match = ITEM.fullmatch(part)
        if not match:
            raise ValueError('unparsed expression: ' + part)
        size, value, name, high, low = match.groups()
        if size:
            out += [None] * int(size)
        elif high is None:
            span = widths.get(name)
            out += [name] if span is None else [f'{name}[{i}]' for i in range_of(*span)]
        elif low is None:
            out.append(f'{name}[{high}]')
        else:
            out += [f'{name}[{i}]' for i in range_of(int(high), int(low))]
    return out


def split_top(expr):
    parts, depth, start = [], 0, 0
    for i, char in enumerate(expr):
        depth += char in '(['
        depth -= char in ')]'
        if char == ',' and depth == 0:
            parts.append(expr[start:i])
            start = i + 1
    parts.append(expr[start:])
    return [p for p in parts if p.strip()]


def range_of(high, low):
    return range(high, low - 1, -1) if high >= low else range(high, low + 1)


def parse_module(body, pins, state, units, top, bodies):
    """Ports, widths, cells (kind, inputs, outputs) of one module."""
    widths, ports, cells = {}, {}, []
    for statement in body:
        head = statement.split()[0]
        if head in ('input', 'output', 'inout', 'wire'):
            match = re.match(r'(\w+)\s*(?:\[(\d+):(\d+)\])?\s*(.*);', statement)
            kind, high, low, names = match.groups()
            for name in names.split(','):
                name = name.strip()
                if high is not None:
                    widths[name] = (int(high), int(low))
                if kind != 'wire':
                    ports[name] = kind
        elif head == 'assign':
            left, right = statement[7:-1].split('=', 1)
            for lhs, rhs in zip(bits(left, widths), bits(right, widths)):
                cells.append(('wire', [rhs] if rhs else [], [lhs]))
        else:
            match = re.match(r'(' + NAME + r')\s*(?:#\((?:[^()]|\([^()]*\))*\))?\s+(' + NAME + r')\s*\((.*)\)\s*;$',
                             statement)
            kind, name, conns = match.groups()
            ins, outs, connected = [], [], {}
            for conn in re.finditer(r'\.(' + NAME + r')\s*\(', conns):
                pin = conn.group(1)
                end, depth = conn.end(), 1
                while depth:
                    depth += conns[end] == '('
                    depth -= conns[end] == ')'
                    end += 1
                net_bits = bits(conns[conn.end():end - 1], widths) if conns[conn.end():end - 1].strip() else []
                connected[pin] = net_bits
                if kind in pins:
                    (outs if pins[kind].get(pin) == 'output' else ins).append(net_bits[0] if net_bits else None)
                else:
                    direction = units[kind]['ports'].get(pin) if kind in units else (
                        'output' if pin.endswith('_o') else 'input')
                    (outs if direction == 'output' else ins).extend((pin, i, b) for i, b in enumerate(net_bits))
            if kind in units and top:
                cells.append(('unit', kind, name, ins, outs))
            elif kind in bodies:
                cells.extend(inline(bodies[kind], name, connected))
            elif kind in pins and kind not in state:
                # Synthesis also uses the kit's clock inverters (CKINVDC) on data nets
                logic = not re.match(r'(BUF|INV|CKINV|HB\d)', kind)
                cells.append(('logic' if logic else 'wire', [b for b in ins if b], [b for b in outs if b]))
            else:
                # registers and boxes: outputs start a path, inputs end one
                cells.append(('state', net_list(ins), net_list(outs)))
    return widths, ports, cells


def inline(body, instance, connected):
    """Cells of a kept module inside a unit, on the nets of the unit, so that paths run through it."""
    widths, ports, cells = body
    mapping = {}
    for port in ports:
        span = widths.get(port)
        names = [port] if span is None else [f'{port}[{i}]' for i in range_of(*span)]
        mapping.update(zip(names, connected.get(port, [])))

    def rename(nets):
        renamed = [mapping[net] if net in mapping else f'{instance}/{net}' for net in nets]
        return [net for net in renamed if net]

    return [(kind, rename(ins), rename(outs)) for kind, ins, outs in cells]


def net_list(side):
    return [b[2] if isinstance(b, tuple) else b for b in side if b and (not isinstance(b, tuple) or b[2])]


def port_bits(ports, widths, direction):
    for name, kind in ports.items():
        if kind == direction:
            span = widths.get(name)
            yield from ([name] if span is None else [f'{name}[{i}]' for i in range_of(*span)])


def longest(cells, sources):
    """Forward longest paths: for each net, a dict source tag -> logic depth."""
    readers, drivers = defaultdict(list), defaultdict(int)
    comb = [i for i, cell in enumerate(cells) if cell[0] in ('logic', 'wire')]
    for index in comb:
        for net in cells[index][2]:
            drivers[net] += 1
        for net in set(cells[index][1]):
            readers[net].append(index)
    waiting = {i: sum(drivers.get(net, 0) for net in set(cells[i][1])) for i in comb}
    arrival = dict(sources)
    ready = [i for i in comb if waiting[i] == 0]
    while ready:
        index = ready.pop()
        kind, ins, outs = cells[index]
        merged = {}
        for net in ins:
            for tag, depth in arrival.get(net, {}).items():
                merged[tag] = max(merged.get(tag, -1), depth + (kind == 'logic'))
        for net in outs:
            if net in arrival:
                old = arrival[net]
                arrival[net] = {t: max(merged.get(t, -1), old.get(t, -1)) for t in old.keys() | merged.keys()}
            else:
                arrival[net] = merged
            for reader in readers[net]:
                waiting[reader] -= 1
                if waiting[reader] == 0:
                    ready.append(reader)
    return arrival


def unit_depths(widths, ports, cells):
    """Per output bit: depth from a register and from each input port; per input bit: depth to a register."""
    register_outs = {net for c in cells if c[0] == 'state' for net in c[2]}
    sources = {net: {'reg': 0} for net in register_outs}
    inputs = list(port_bits(ports, widths, 'input'))
    for net in inputs:
        sources[net] = {net.split('[')[0]: 0}
    arrival = longest(cells, sources)
    outputs = {net: arrival.get(net, {}) for net in port_bits(ports, widths, 'output')}
    # Backward: reverse the cells and time from the register inputs
    reverse = [(k, outs, ins) for k, ins, outs in cells if k in ('logic', 'wire')]
    ends = {net: {'reg': 0} for c in cells if c[0] == 'state' for net in c[1]}
    back = longest(reverse, ends)
    names = defaultdict(list)
    for net in list(outputs) + inputs:
        names[net.split('[')[0]].append(net)
    return {'ports': ports, 'bits': names, 'out': outputs,
            'in': {net: back.get(net, {}).get('reg', -1) for net in inputs}}


def tcl_words(text, start):
    """Words of one Tcl command from start, with braced words whole, up to the newline that ends it."""
    words, i = [], start
    while i < len(text):
        char = text[i]
        if char == '\n':
            break
        if char in ' \t':
            i += 1
        elif char == '\\' and text[i + 1:i + 2] == '\n':
            i += 2
        elif char == '{':
            depth, j = 1, i + 1
            while depth:
                depth += {'{': 1, '}': -1}.get(text[j], 0)
                j += 1
            words.append(text[i + 1:j - 1])
            i = j
        else:
            j = i
            while j < len(text) and text[j] not in ' \t\n':
                j += 1
            words.append(text[i:j])
            i = j
    return words


def read_exceptions(path):
    """The border_exception entries of the constraints: name, sender and receiver patterns, middle unit
    and the middle unit's output patterns on the path."""
    text = open(path).read()
    entries = []
    for match in re.finditer(r'^border_exception[ \t]', text, re.M):
        words = tcl_words(text, match.end())
        if len(words) < 4:
            raise ValueError('unparsed border_exception in ' + path + ': ' + ' '.join(words))
        name, senders, receivers = words[0], words[1].split(), words[2].split()
        middle, outputs = None, ['*']
        if len(words) > 4:
            if len(words) not in (7, 8) or words[4] != '-through':
                raise ValueError('unparsed border_exception ' + name + ' in ' + path)
            middle = words[5]
            if len(words) == 8:
                outputs = words[7].split()
        entries.append((name, senders, receivers, (middle, outputs)))
    return entries


def border_class(exceptions, sender, receiver, send, between, feed):
    """ok: the sender's port comes from a register through buffers and inverters alone, and nothing lies
    between the units; exception: the constraints give the group a split budget; open: neither."""
    registered = send <= 0 and not feed
    if registered and between == 0:
        return 'ok'
    for _, senders, receivers, (middle, outputs) in exceptions:
        if not any(fnmatch.fnmatchcase(receiver, p) for p in receivers):
            continue
        named = any(fnmatch.fnmatchcase(sender, p) for p in senders)
        if middle == 'mk_engine':
            if (named or (not senders and registered)) and between > 0:
                return 'exception'
        elif middle is not None:
            unit, port = sender.split('.', 1)
            if unit == middle and any(fnmatch.fnmatchcase(port, p) for p in outputs) and between == 0:
                return 'exception'
        elif named and between == 0:
            return 'exception'
    return 'open'


def main():
    args = sys.argv[1:]
    sdc = os.path.join(os.path.dirname(os.path.abspath(__file__)), 'mk_engine.sdc')
    if '--sdc' in args:
        sdc = args.pop(args.index('--sdc') + 1)
        args.remove('--sdc')
    exceptions = read_exceptions(sdc)
    netlist, top, libs = args[0], args[1], args[2:]
    pins, state = read_liberty(libs)
    units, bodies = {}, {}
    rows = defaultdict(lambda: [-1, -1, -1, set(), set()])
    for module, body in statements(netlist):
        widths, ports, cells = parse_module(body, pins, state, units, module == top, bodies)
        if module != top:
            units[module] = unit_depths(widths, ports, cells)
            bodies[module] = (widths, ports, cells)
            continue
        # Around the units: sources are the units' output bits, tagged by instance and port
        sources, ends = {}, []
        for cell in cells:
            if cell[0] != 'unit':
                continue
            _, kind, inst, ins, outs = cell
            info = units[kind]
            for port, i, net in outs:
                if net is None:
                    continue
                depths = info['out'].get(bit_name(info, port, i), {})
                tag = (inst, kind, port, max(depths.values(), default=-1), tuple(sorted(t for t in depths if t != 'reg')))
                sources.setdefault(net, {})[tag] = 0
            for port, i, net in ins:
                if net is None:
                    continue
                ends.append((inst, kind, port, info['in'].get(bit_name(info, port, i), -1), net))
        arrival = longest(cells, sources)
        for inst, kind, port, receive, net in ends:
            for (src_inst, src_kind, src_port, send, through), between in arrival.get(net, {}).items():
                key = (unit_name(src_kind), src_port, unit_name(kind), port)
                row = rows[key]
                if send + between + receive > row[0] + row[1] + row[2]:
                    row[:3] = [send, between, receive]
                row[3].add(through)
                row[4].update([src_inst, inst])
    table = []
    order = {'open': 0, 'exception': 1, 'ok': 2}
    for (src, src_port, dst, dst_port), (send, between, receive, through, insts) in rows.items():
        feed = sorted({t for group in through for t in group})
        sender, receiver = f'{src}.{src_port}', f'{dst}.{dst_port}'
        kind = border_class(exceptions, sender, receiver, send, between, feed)
        table.append((order[kind], -(send + between + receive), sender, receiver,
                      send, between, receive, ' '.join(feed), kind))
    table.sort()
    print('border\tsender\treceiver\tsend\tbetween\treceive\ttotal\tsender inputs through')
    for _, total, src, dst, send, between, receive, feed, kind in table:
        print(f"{kind}\t{src}\t{dst}\t{send}\t{between}\t{receive}\t{-total}\t{feed}")


def bit_name(info, port, index):
    """Port bit name of the index-th connected bit, most significant first."""
    names = info['bits'].get(port, [port])
    return names[index] if index < len(names) else port


def unit_name(kind):
    return re.sub(r'((__[0-9a-f]+)?(__net\d+)?|\$\w+)$', '', kind)


if __name__ == '__main__':
    main()

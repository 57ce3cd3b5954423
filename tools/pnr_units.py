#!/usr/bin/env python3
"""Split a routed netlist that keeps its units into one input per check."""

import os
import re
import sys

MODULE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*[(;#]", re.M)
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+\s|[A-Za-z_][\w$]*)\s*\(", re.M)
BOX_NOTE = re.compile(r"^//\s*(\S+):\s*(\w+)\s*(?:#\((.*)\))?\s*$", re.M)
PARAMETER = re.compile(r"\.(\w+)\((\d+)'([bdh])([0-9a-fA-F]+)\)")
BASES = {"b": 2, "d": 10, "h": 16}
KEYWORDS = {"module", "input", "output", "inout", "wire", "assign", "reg", "endmodule"}
DECLARATION = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?(\\\S+|[A-Za-z_][\w$]*)\s*;", re.M)
CHECK_TOP = "cz_unit_check"


def modules_of(text):
    """Module name -> its text, in file order."""
    starts = [(match.start(), match.group(1)) for match in MODULE.finditer(text)]
    modules = {}
    for index, (start, name) in enumerate(starts):
        end = text.index("endmodule", start) + len("endmodule")
        if index + 1 < len(starts) and end > starts[index + 1][0]:
            sys.exit(f"pnr_units: module {name} has no endmodule of its own")
        modules[name] = text[start:end] + "\n"
    return modules


def instances_of(body):
    """(module, instance) pairs of a module's text."""
    pairs = []
    for match in INSTANCE.finditer(body):
        kind, name = match.group(1), match.group(2).strip()
        if kind in KEYWORDS:
            continue
        pairs.append((kind, name))
    return pairs


def below(name, modules):
    """The module and every netlist module that it holds, depth first."""
    seen = []
    stack = [name]
    while stack:
        current = stack.pop()
        if current in seen:
            continue
        seen.append(current)
        for kind, _ in instances_of(modules[current]):
            if kind in modules:
                stack.append(kind)
    return seen


def ports_of(module_text):
    """Ports of a netlist module in header order: (direction, name, msb, lsb)."""
    ports = []
    for match in DECLARATION.finditer(module_text):
        direction, msb, lsb, name = match.groups()
        if msb is None:
            ports.append((direction, name, None, None))
        else:
            ports.append((direction, name, int(msb), int(lsb)))
    return ports


def undriven_bits(module_text, ports):
    """Output bits that nothing in the module body names, as port -> bits.

    Layout removes the logic behind a unit output that nothing in the tile
    reads, and leaves the port bit with no net at all. A bit that the body
    names, alone or through its whole port, is taken as driven.
    """
    body = DECLARATION.sub("", module_text.split(";", 1)[1])
    names = {}
    for match in re.finditer(r"(\\\S+|[A-Za-z_][\w$]*)(\s*\[(\d+)\])?", body):
        names.setdefault(match.group(1), set()).add(
            None if match.group(3) is None else int(match.group(3)))
    missing = {}
    for direction, name, msb, lsb in ports:
        if direction != "output":
            continue
        seen = names.get(name, set())
        if None in seen:
            continue
        if msb is None:
            missing[name] = [None]
            continue
        low, high = min(msb, lsb), max(msb, lsb)
        bits = [bit for bit in range(low, high + 1) if bit not in seen]
        if bits:
            missing[name] = bits
    return missing


IDENT = r"(?:\\\S+\s|[A-Za-z_][\w$]*)"
ITEM = re.compile(r"^(\\\S+|[A-Za-z_][\w$]*)\s*(?:\[(\d+)\])?$")
CONSTANT = re.compile(r"^(\d+)'[bhd][0-9a-fA-FxXzZ_]+$")


def connections_of(module_text, kind, name):
    """Port -> connected expression of one instance in a module's text."""
    match = re.search(rf"^\s*{re.escape(kind)}\s+{re.escape(name)}\s*\(", module_text, re.M)
    if not match:
        return {}
    depth, index = 1, match.end()
    while depth:
        char = module_text[index]
        depth += {"(": 1, ")": -1}.get(char, 0)
        index += 1
    text = module_text[match.end():index - 1]
    ports = {}
    for port in re.finditer(r"\.(\w+)\s*\(", text):
        depth, end = 1, port.end()
        while depth:
            depth += {"(": 1, ")": -1}.get(text[end], 0)
            end += 1
        ports[port.group(1)] = text[port.end():end - 1].strip()
    return ports


def items_of(expression):
    """The parts of a connection, most significant first."""
    expression = expression.strip()
    if expression.startswith("{") and expression.endswith("}"):
        expression = expression[1:-1]
    return [item.strip() for item in expression.split(",") if item.strip()]


def widths_of(module_text):
    """Declared width of every port and wire of a netlist module."""
    widths = {}
    for match in re.finditer(rf"^\s*(?:input|output|inout|wire)\s+(?:\[(\d+):(\d+)\]\s*)?({IDENT})\s*;",
                             module_text, re.M):
        msb, lsb, name = match.groups()
        widths[name.strip()] = 1 if msb is None else abs(int(msb) - int(lsb)) + 1
    return widths


def names_in_body(module_text):
    """Identifier -> bit indices that the body of a module names (None: whole)."""
    body = DECLARATION.sub("", module_text.split(";", 1)[1])
    body = re.sub(r"^\s*wire\b[^;]*;", "", body, flags=re.M)
    names = {}
    for match in re.finditer(r"(\\\S+\s|[A-Za-z_][\w$]*)(\s*\[(\d+)\])?", body):
        names.setdefault(match.group(1).strip(), set()).add(
            None if match.group(3) is None else int(match.group(3)))
    return names


def floating_unit_inputs(top_text, net_units, modules):
    """Scalar nets of the top that nothing drives and that only unit inputs
    read, each with the unit input bits it reaches.

    Layout leaves such a net where it removed the logic behind a unit
    output that the reading unit does not use. A net that also meets a
    cell pin, a port or an assign is taken as driven.
    """
    widths = widths_of(top_text)
    body = DECLARATION.sub("", top_text.split(";", 1)[1])
    body = re.sub(r"^\s*wire\b[^;]*;", "", body, flags=re.M)
    counts = {}
    for match in re.finditer(r"(\\\S+\s|[A-Za-z_][\w$]*)", body):
        counts[match.group(1).strip()] = counts.get(match.group(1).strip(), 0) + 1
    declared = re.findall(rf"^\s*wire\s+({IDENT})\s*;", top_text, re.M)
    scalars = {name.strip() for name in declared}
    reached = {}
    for name, kind in net_units.items():
        ports = {port[1]: port for port in ports_of(modules[kind])}
        for port, expression in connections_of(top_text, kind, name).items():
            if port not in ports or ports[port][0] != "input":
                continue
            _, _, msb, lsb = ports[port]
            position = 0
            for item in items_of(expression):
                constant = CONSTANT.match(item)
                match = ITEM.match(item)
                if constant:
                    width = int(constant.group(1))
                elif match and match.group(2) is not None:
                    width = 1
                elif match:
                    width = widths.get(match.group(1).strip(), 1)
                else:
                    raise ValueError(f"pnr_units: cannot read the connection {item!r} of {name}.{port}")
                if match and match.group(2) is None and match.group(1).strip() in scalars:
                    if msb is None:
                        bit = None
                    elif msb >= lsb:
                        bit = msb - position
                    else:
                        bit = msb + position
                    reached.setdefault(match.group(1).strip(), []).append((name, kind, port, bit))
                position += width
    return {net: readers for net, readers in reached.items() if counts.get(net, 0) == len(readers)}


def wrapper(module, ports, dropped, removed):
    """A top with the ports of MODULE that holds it and passes on every
    output bit but those dropped, which it ties to 0.

    The ports keep their ranges, so that the stages of the unit's own
    synthesis still fit. Ports in REMOVED are left off the instance too, for
    a reference written without them.
    """
    header = []
    body = []
    connections = []
    for direction, name, msb, lsb in ports:
        width = "" if msb is None else f"[{msb}:{lsb}] "
        header.append(f"  {direction} {width}{name};")
        bits = dropped.get(name, [])
        if direction != "output" or not bits:
            connections.append(f"    .{name}({name})")
            continue
        if name in removed or bits == [None] or len(bits) == abs(msb - lsb) + 1:
            zeros = "1'b0" if msb is None else f"{{{abs(msb - lsb) + 1}{{1'b0}}}}"
            body.append(f"  assign {name} = {zeros};")
            if name not in removed:
                connections.append(f"    .{name}()")
            continue
        low, high = min(msb, lsb), max(msb, lsb)
        wire = f"{name}_all"
        body.append(f"  wire [{high}:{low}] {wire};")
        parts = [f"1'b0" if bit in bits else f"{wire}[{bit}]" for bit in range(high, low - 1, -1)]
        body.append(f"  assign {name} = {{{', '.join(parts)}}};")
        connections.append(f"    .{name}({wire})")
    names = [line.split()[-1].rstrip(";") for line in header]
    lines = [f"module {CHECK_TOP}({', '.join(names)});"]
    lines.extend(header)
    lines.extend(body)
    lines.append(f"  {module} u_unit (")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def reads_bit(modules, kind, port, bit, depth=0):
    """Whether module KIND reads bit BIT of its input PORT.

    A bit that the body names, or the whole port named outside the
    connections of the module's own submodules, counts as read. Where the
    port only passes into a submodule, the bit is followed into it.
    """
    if depth > 16:
        return True
    # A one-bit input counts as read wherever the body names it
    if bit is None:
        return port in names_in_body(modules[kind])
    text = modules[kind]
    body = text.split(";", 1)[1]
    passed = []
    for sub_kind, sub_name in instances_of(body):
        if sub_kind not in modules:
            continue
        sub_ports = {entry[1]: entry for entry in ports_of(modules[sub_kind])}
        for sub_port, expression in connections_of(text, sub_kind, sub_name).items():
            items = items_of(expression)
            if not any(ITEM.match(item) and ITEM.match(item).group(1).strip() == port for item in items):
                continue
            body = body.replace(expression, "", 1)
            if sub_port not in sub_ports:
                return True
            _, _, msb, lsb = sub_ports[sub_port]
            # A one-bit port takes one bit of ours, which need not be this one
            if msb is None:
                msb = lsb = 0
            width = abs(msb - lsb) + 1
            position = 0
            for item in reversed(items):
                match = ITEM.match(item)
                item_width = 1
                if match and match.group(1).strip() == port and match.group(2) is None:
                    own = [entry for entry in ports_of(text) if entry[1] == port]
                    if not own or own[0][2] is None:
                        return True
                    item_width = abs(own[0][2] - own[0][3]) + 1
                    if min(own[0][2], own[0][3]) <= bit < min(own[0][2], own[0][3]) + item_width:
                        offset = bit - min(own[0][2], own[0][3])
                        passed.append((sub_kind, sub_port, min(msb, lsb) + position + offset))
                elif match and match.group(1).strip() == port and int(match.group(2)) == bit:
                    passed.append((sub_kind, sub_port, min(msb, lsb) + position))
                elif CONSTANT.match(item):
                    item_width = int(CONSTANT.match(item).group(1))
                elif match and match.group(2) is None:
                    item_width = widths_of(text).get(match.group(1).strip(), 1)
                position += item_width
            if position != width:
                return True
    seen = names_in_body("x;" + DECLARATION.sub("", body)).get(port, set())
    if None in seen or bit in seen:
        return True
    return any(reads_bit(modules, sub_kind, sub_port, sub_bit, depth + 1)
               for sub_kind, sub_port, sub_bit in passed)


def box_wrapper(box, inner, ports, dropped, unread):
    """A module named BOX that holds INNER with the same ports, ties the
    dropped output bits to 0 towards the top and the unread input bits to 0
    towards INNER."""
    header = []
    body = []
    connections = []
    for direction, name, msb, lsb in ports:
        width = "" if msb is None else f"[{msb}:{lsb}] "
        header.append(f"  {direction} {width}{name};")
        if direction == "input" and name in unread and msb is not None:
            low, high = min(msb, lsb), max(msb, lsb)
            wire = f"{name}_read"
            parts = ["1'b0" if bit in unread[name] else f"{name}[{bit}]" for bit in range(high, low - 1, -1)]
            body.append(f"  wire [{high}:{low}] {wire};")
            body.append(f"  assign {wire} = {{{', '.join(parts)}}};")
            connections.append(f"    .{name}({wire})")
            continue
        bits = dropped.get(name, []) if direction == "output" else []
        if not bits:
            connections.append(f"    .{name}({name})")
            continue
        if bits == [None] or len(bits) == abs(msb - lsb) + 1:
            zeros = "1'b0" if msb is None else f"{{{abs(msb - lsb) + 1}{{1'b0}}}}"
            body.append(f"  assign {name} = {zeros};")
            connections.append(f"    .{name}()")
            continue
        low, high = min(msb, lsb), max(msb, lsb)
        wire = f"{name}_all"
        body.append(f"  wire [{high}:{low}] {wire};")
        parts = ["1'b0" if bit in bits else f"{wire}[{bit}]" for bit in range(high, low - 1, -1)]
        body.append(f"  assign {name} = {{{', '.join(parts)}}};")
        connections.append(f"    .{name}({wire})")
    names = [line.split()[-1].rstrip(";") for line in header]
    lines = [f"module {box}({', '.join(names)});"]
    lines.extend(header)
    lines.extend(body)
    lines.append(f"  {inner} u_unit (")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def box_wrappers(boxes_text, dropped_by_box, unread_by_box):
    """The boxes file with every box whose unit leaves outputs undriven, or
    whose unit leaves inputs unread that the routed top does not drive,
    turned into a module that holds the box and ties those bits to 0."""
    text = boxes_text
    boxes = {match.group(1): match.start() for match in MODULE.finditer(boxes_text)}
    for box in sorted(set(dropped_by_box) | set(unread_by_box)):
        if box not in boxes:
            raise ValueError(f"pnr_units: no box {box} in the boxes file")
        module_text = modules_of(boxes_text)[box]
        ports = ports_of(module_text)
        inner = f"{box}__unit"
        start = re.search(rf"^module\s+{re.escape(box)}\s*\(", text, re.M)
        text = text[:start.start()] + re.sub(rf"^module\s+{re.escape(box)}\b", f"module {inner}",
                                              text[start.start():], count=1, flags=re.M)
        dropped = dropped_by_box.get(box, (None, {}))[1]
        text += "\n" + box_wrapper(box, inner, ports, dropped, unread_by_box.get(box, {}))
    return text


def main():
    if len(sys.argv) not in (5, 6):
        sys.exit("usage: tools/pnr_units.py NETLIST TOP REF_DIR OUT_DIR [NET_TOP]")
    netlist, top, ref_dir, out_dir = sys.argv[1:5]
    # NET_TOP names the netlist module of a unit that is itself split into
    # its kept parts; its undriven outputs then leave the check as a unit's do
    nested = len(sys.argv) == 6
    net_top = sys.argv[5] if nested else top
    with open(netlist) as handle:
        modules = modules_of(handle.read())
    with open(os.path.join(ref_dir, "ref.v")) as handle:
        ref_text = handle.read()
    with open(os.path.join(ref_dir, "ref.v.boxes")) as handle:
        boxes_text = handle.read()
    if net_top not in modules:
        sys.exit(f"pnr_units: no module {net_top} in {netlist}")

    # Boxes of the reference: RTL module and parameters
    boxes = {}
    for match in MODULE.finditer(boxes_text):
        boxes[match.group(1)] = (match.group(1), [])
    for match in BOX_NOTE.finditer(boxes_text):
        box, base, parameters = match.group(1), match.group(2), match.group(3) or ""
        values = [f"{key}={int(value, BASES[base])}" for key, _, base, value in PARAMETER.findall(parameters)]
        boxes[box] = (base, values)

    # Unit instances, matched by instance name
    ref_modules = modules_of(ref_text)
    ref_units = {name: kind for kind, name in instances_of(ref_modules[top]) if kind in boxes}
    net_units = {name: kind for kind, name in instances_of(modules[net_top]) if kind in modules}
    failures = []
    for name in sorted(set(ref_units) - set(net_units)):
        failures.append(f"the reference holds unit {name}, the netlist has no module for it")
    for name in sorted(set(net_units) - set(ref_units)):
        failures.append(f"the netlist holds module {net_units[name]} at {name}, the reference has no box there")

    # Every netlist module lies in the top or under one unit
    covered = {net_top}
    for name in net_units:
        covered.update(below(net_units[name], modules))
    for name in modules:
        if name not in covered:
            failures.append(f"netlist module {name} is in no unit")
    if failures:
        for failure in failures:
            print(f"pnr_units: {failure}")
        return 1

    # Top with its units renamed to the boxes
    top_text = modules[net_top]
    for name, kind in net_units.items():
        escaped = re.escape(name)
        top_text, count = re.subn(rf"^(\s*){re.escape(kind)}(\s+{escaped}\s*\()",
                                  rf"\g<1>{ref_units[name]}\g<2>", top_text, flags=re.M)
        if count != 1:
            print(f"pnr_units: instance {name} of {kind} found {count} times in {top}")
            return 1
    # Nets that only feed unit inputs and that nothing drives are tied to 0
    # in the top's check, when the unit that reads them leaves those bits
    # unread, so the value cannot matter
    floating = floating_unit_inputs(modules[net_top], net_units, modules)
    ties = []
    unread_by_box = {}
    for net, readers in sorted(floating.items()):
        for name, kind, port, bit in readers:
            if reads_bit(modules, kind, port, bit):
                print(f"pnr_units: net {net} has no driver and {name}.{port} bit {bit} reads it")
                return 1
            unread_by_box.setdefault(ref_units[name], {}).setdefault(port, set()).add(bit)
        ties.append(net)
        shown = ", ".join(f"{name}.{port}[{bit}]" for name, _, port, bit in readers)
        print(f"top: net {net} has no driver and reaches only unread unit inputs ({shown}); tied to 0 in its check")
    if ties:
        end = top_text.rstrip().rfind("endmodule")
        top_text = top_text[:end] + "".join(f"  assign {net} = 1'b0;\n" for net in ties) + top_text[end:]
    os.makedirs(os.path.join(out_dir, "top", "in"), exist_ok=True)
    with open(os.path.join(out_dir, "top", "in", "net.v"), "w") as handle:
        handle.write(top_text)
    with open(os.path.join(out_dir, "top", "tied.txt"), "w") as handle:
        handle.write("".join(f"{net}\n" for net in ties))

    # Outputs of a nested top that layout left undriven
    top_ports = ports_of(modules[net_top])
    top_missing = undriven_bits(modules[net_top], top_ports) if nested else {}
    with open(os.path.join(out_dir, "top", "dropped.txt"), "w") as handle:
        widths = {name: None if msb is None else abs(msb - lsb) + 1 for _, name, msb, lsb in top_ports}
        for port, bits in sorted(top_missing.items()):
            whole = bits == [None] or len(bits) == widths[port]
            shown = "all" if whole else " ".join(str(bit) for bit in bits)
            handle.write(f"{port} {shown}\n")
            print(f"top: output {port} bits {shown} have no driver in the routed netlist")
    if top_missing:
        with open(os.path.join(out_dir, "top", "in", "check_net.v"), "w") as handle:
            handle.write(wrapper(net_top, top_ports, top_missing, set()))
        with open(os.path.join(out_dir, "top", "in", "check_ref.v"), "w") as handle:
            handle.write(wrapper(top, top_ports, top_missing, set()))

    # One input per unit
    lines = []
    dropped_by_box = {}
    for name in sorted(net_units):
        kind = net_units[name]
        box = ref_units[name]
        base, parameters = boxes[box]
        folder = os.path.join(out_dir, box, "in")
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "net.v"), "w") as handle:
            for module in below(kind, modules):
                handle.write(modules[module])

        # Outputs that the layout left with no driver leave the check on
        # both sides, each as a port (dropped.txt) or as single bits
        ports = ports_of(modules[kind])
        missing = undriven_bits(modules[kind], ports)
        with open(os.path.join(out_dir, box, "dropped.txt"), "w") as handle:
            for port, bits in sorted(missing.items()):
                whole = bits == [None] or any(
                    port == name and msb is not None and len(bits) == abs(msb - lsb) + 1
                    for _, name, msb, lsb in ports)
                shown = "all" if whole else " ".join(str(bit) for bit in bits)
                handle.write(f"{port} {shown}\n")
                print(f"unit {name}: output {port} bits {shown} have no driver in the routed unit")
        if missing:
            dropped_by_box[box] = (ports, missing)
            removed = {line.split()[0] for line in open(os.path.join(out_dir, box, "dropped.txt"))
                       if line.split()[1] == "all"}
            with open(os.path.join(folder, "check_net.v"), "w") as handle:
                handle.write(wrapper(kind, ports, missing, set()))
            with open(os.path.join(folder, "check_ref.v"), "w") as handle:
                handle.write(wrapper(base, ports, missing, removed))
        lines.append(" ".join([box, kind, name, base] + parameters))
    with open(os.path.join(out_dir, "units.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    # The top's check sees the outputs that a unit leaves undriven as 0 on
    # both sides, as the unit's own check does, and the unit inputs that the
    # tied nets reach as 0 on both sides too
    with open(os.path.join(out_dir, "top", "in", "check_boxes.v"), "w") as handle:
        handle.write(box_wrappers(boxes_text, dropped_by_box, unread_by_box))
    for line in lines:
        print(f"unit {line}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

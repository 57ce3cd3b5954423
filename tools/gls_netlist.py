#!/usr/bin/env python3
"""Join the gatesyn netlists of the 2 by 2 mesh by hierarchy for the netlist test."""

import os
import re
import sys

FLOP = re.compile(r"(link_valid_r|credit_r\[[0-9]+\]|credit_valid_r|credit_vc_r)\$")
PROBES = [
    re.compile(r"\.u_(req|rsp)_rtr\.g_output\[[0-9]+\]\.u_output\.link_valid_r$"),
    re.compile(r"\.u_(req|rsp)_rtr\.g_input\[[0-9]+\]\.u_input\.credit_r\[[0-9]+\]$"),
    re.compile(r"\.u_ni\.u_tx_(req|rsp)\.link_valid_r$"),
    re.compile(r"\.u_ni\.u_rx_(req|rsp)\.credit_(valid|vc)_r$"),
]
INSTANCE = re.compile(r"^  ([A-Za-z_][A-Za-z0-9_$]*) (\\\S+ |[A-Za-z_][A-Za-z0-9_$]*) ?\($")
OUTPUT_PIN = re.compile(r"^    \.QN?\(([A-Za-z_][A-Za-z0-9_]*)\),?$")
MODULE = re.compile(r"^module ([A-Za-z_][A-Za-z0-9_$]*) ?\(")
NOTE = re.compile(r"\[SV-071\].* (cz_tile__[0-9a-f]+) stands for cz_tile #\((.*)\)\s*$")
PARAM = re.compile(r"\.([A-Za-z_][A-Za-z0-9_]*)\(([^()]*)\)")


def fail(message):
    print(f"GLS FAIL: {message}")
    sys.exit(1)


def number(text):
    match = re.fullmatch(r"(?:[0-9]*'[sS]?([bBdDhH]))?([0-9a-fA-F_]+)", text.strip())
    if not match:
        return text.strip()
    base = {"b": 2, "d": 10, "h": 16}[(match.group(1) or "d").lower()]
    return int(match.group(2).replace("_", ""), base)


def parse_params(text):
    pairs = {}
    for word in text.replace(",", " ").split():
        name, _, value = word.partition("=")
        pairs[name] = number(value)
    return pairs


# The box that gatesyn made of each kind, from the SV-071 notes that name
# every box by its parameters
def boxes_of(log_path, kinds, common):
    notes = {}
    with open(log_path, errors="replace") as log:
        for line in log:
            match = NOTE.search(line)
            if match:
                notes[match.group(1)] = {
                    name: number(value) for name, value in PARAM.findall(match.group(2))
                }
    if not notes:
        fail(f"no box notes in {log_path}")
    boxes = {}
    for kind, params in kinds.items():
        wanted = {**common, **params}
        fits = [
            box
            for box, given in notes.items()
            if all(given.get(name) == value for name, value in wanted.items())
        ]
        if len(fits) != 1:
            fail(f"{len(fits)} boxes of the fabric fit the {kind} tile")
        boxes[kind] = fits[0]
    if len(set(boxes.values())) != len(boxes):
        fail("two kinds of tile fit one box")
    return boxes


# Copy one netlist with its modules renamed. Every tile netlist has its
# own cz_rtr, cz_home and other kept units, so each kind's modules take
# its box name as a prefix to keep the three apart.
def copy_netlist(source, target, rename, boxes=()):
    modules = {}
    with open(source) as text:
        for line in text:
            match = MODULE.match(line)
            if match:
                modules[match.group(1)] = rename(match.group(1))
    if not modules:
        fail(f"{source} has no module")
    children = {}
    flops = {}
    module = None
    cell = None
    with open(source) as text, open(target, "w") as out:
        for line in text:
            match = MODULE.match(line)
            if match:
                module = modules[match.group(1)]
                children[module] = []
                flops[module] = []
                line = f"module {module}{line[match.end(1):]}"
                out.write(line)
                continue
            match = INSTANCE.match(line)
            if match and module is not None:
                kind, name = match.group(1), match.group(2).strip()
                if kind in modules:
                    children[module].append((modules[kind], name))
                    line = f"  {modules[kind]}{line[match.end(1):]}"
                    cell = None
                elif kind in boxes:
                    children[module].append((kind, name))
                    cell = None
                elif name.startswith("\\") and FLOP.search(name):
                    cell = name
                else:
                    cell = None
            elif cell is not None and line.startswith("    .Q"):
                pin = OUTPUT_PIN.match(line.rstrip("\n"))
                if not pin:
                    fail(f"output pin of {cell} in {source} does not parse: {line.strip()}")
                flops[module].append((cell, pin.group(1)))
                cell = None
            elif cell is not None and line.startswith("  );"):
                fail(f"flip-flop {cell} in {source} has no Q or QN pin")
            out.write(line)
    return modules, children, flops


def main():
    if len(sys.argv) != 3:
        fail("usage: gls_netlist.py SYN_DIR OUT_DIR")
    syn, out = sys.argv[1:]
    kinds = {}
    for spec in os.environ.get("MESH2_KINDS", "").split():
        kind, _, params = spec.partition(":")
        kinds[kind] = parse_params(params)
    if not kinds:
        fail("MESH2_KINDS is not set")
    common = parse_params(os.environ.get("MESH2_PARAMS", ""))
    if not common:
        fail("MESH2_PARAMS is not set")

    fabric = os.path.join(syn, "fabric", "netlist.v")
    for path in [fabric] + [os.path.join(syn, f"tile_{kind}", "netlist.v") for kind in kinds]:
        if not os.path.isfile(path) or os.path.getsize(path) == 0:
            fail(f"no netlist {path}")
    boxes = boxes_of(os.path.join(syn, "fabric", "synth.log"), kinds, common)

    # The fabric's top is renamed so that dv/top/cz_fabric_gl.sv can stand
    # in for cz_fabric under tb_top
    top = "cz_fabric_netlist"
    files = [os.path.join(out, f"{top}.v")]
    modules, children, flops = copy_netlist(
        fabric, files[0], lambda name: top if name == "cz_fabric" else name, set(boxes.values())
    )
    if top not in modules.values():
        fail(f"{fabric} has no module cz_fabric")
    for kind, box in boxes.items():
        target = os.path.join(out, f"tile_{kind}.v")
        files.append(target)
        names, more_children, more_flops = copy_netlist(
            os.path.join(syn, f"tile_{kind}", "netlist.v"),
            target,
            lambda name, box=box: box if name == "cz_tile" else f"{box}_{name}",
        )
        if box not in names.values():
            fail(f"the {kind} netlist has no module cz_tile")
        children.update(more_children)
        flops.update(more_flops)

    # Every tile of the fabric must be one of the netlists
    tiles = [(box, name) for box, name in children[top] if box.startswith("cz_tile__")]
    if not tiles:
        fail(f"no tile found in {fabric}")
    with open(files[0]) as text:
        used = set(re.findall(r"^  (cz_tile__[0-9a-f]+) ", text.read(), re.M))
    missing = used - set(boxes.values())
    if missing:
        fail(f"no netlist for the tile boxes {' '.join(sorted(missing))}")

    # Probes by hierarchy. A path keeps each instance name as the netlist
    # writes it, with the space that ends an escaped name.
    probes = []

    def walk(module, names, reference):
        for cell, net in flops.get(module, []):
            name = ".".join(names + [cell[1:].rsplit("$", 1)[0]])
            if any(rule.search("." + name) for rule in PROBES):
                probes.append((name, reference + net))
        for child, instance in children.get(module, []):
            written = instance + " ." if instance.startswith("\\") else instance + "."
            walk(child, names + [instance.lstrip("\\")], reference + written)

    walk(top, [], "")
    if not probes:
        fail("no link valid or credit flip-flop found in the netlists")
    with open(os.path.join(out, "cz_gl_probes.svh"), "w") as list_file:
        for name, reference in probes:
            list_file.write(f'`CZ_GL_PROBE("{name}", {reference})\n')

    # A change of names in synthesis would shrink the list without emptying
    # it, so every tile must give both networks' link valids and credits
    for _, instance in tiles:
        tile = instance.lstrip("\\")
        for network in ("req", "rsp"):
            found = [name for name, _ in probes if name.startswith(f"{tile}.u_{network}_rtr.")]
            if not any(PROBES[0].search("." + name) for name in found):
                fail(f"no link valid of the {network} router of {tile}")
            if not any(PROBES[1].search("." + name) for name in found):
                fail(f"no credit of the {network} router of {tile}")

    with open(os.path.join(out, "netlists.f"), "w") as list_file:
        list_file.write("".join(path + "\n" for path in files))
    for kind, box in boxes.items():
        print(f"netlist test: the {kind} tile is {box}")
    print(f"netlist test: {len(probes)} link valid and credit flip-flops probed in {len(tiles)} tiles")


if __name__ == "__main__":
    main()

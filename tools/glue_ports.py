#!/usr/bin/env python3
# ============================================================================
# glue_ports.py
# Glue netlist with its boxes' pins as ports
# ============================================================================
"""Usage: glue_ports.py NETLIST BOXES GLUE_OUT [ROUTED JOINED_OUT]

NETLIST is gatesyn's flat netlist of a parent whose units are boxes. GLUE_OUT
gets the parent's own cells with every box removed. A box pin that meets a
cell becomes a port of the glue (a box output an input, a box input an
output), as does every parent port bit that meets a cell, one bit a port.
Wires that meet no cell (box to box, port to box) are left out of the glue.
Given the routed glue, JOINED_OUT gets one flat module of the parent's name
with the routed cells and the boxes on their original wiring, for the
equivalence check against the RTL.

BOXES is the box file of the equivalence reference, which gives the
direction of every box pin. Cells and RAM macros stay in the glue. Every net
must have exactly one driver, or the script stops.
"""
import re
import sys

CELL_OUTPUTS = {"Y", "QN", "Q", "L", "H", "CON", "SN", "rd_out", "rdata_out"}
LIB_CELL = re.compile(r".*_ASAP7_75t_R|fakeram7_.*|fakeregfile_.*")


def bits_of(expr):
    expr = expr.strip()
    if expr.startswith("{"):
        return [b.strip() for b in expr[1:-1].split(",")]
    return [expr]


def net_text(bit):
    """An escaped name ends at white space, so it gets one before what follows."""
    return bit + " " if bit.startswith("\\") else bit


def port_name(bit):
    match = re.fullmatch(r"(\w+)\[(\d+)\]", bit)
    return "%s_%s" % match.groups() if match else bit


def main():
    netlist, boxes_path, glue_path = sys.argv[1:4]
    routed_path, joined_path = (sys.argv[4:6] + [None, None])[:2]
    text = open(netlist).read()

    # Box pin directions
    box_outputs = {}
    for module, module_body in re.findall(r"^module (\S+)\(.*?\);(.*?)^endmodule",
                                          open(boxes_path).read(), re.M | re.S):
        box_outputs[module] = set(re.findall(r"^\s*output\s+(?:\[\d+:\d+\]\s+)?(\w+);",
                                             module_body, re.M))
    header = re.search(r"module (\w+)\((.*?)\);", text, re.S)
    top = header.group(1)
    body = text[header.end():text.rindex("endmodule")]

    # Ports, one entry a bit
    ports = []
    port_dir = {}
    for direction, width, name in re.findall(r"^\s*(input|output)\s+(\[\d+:\d+\]\s+)?(\w+);",
                                             body, re.M):
        if width:
            high, low = map(int, re.findall(r"\d+", width))
            bits = ["%s[%d]" % (name, i) for i in range(high, low - 1, -1)]
        else:
            bits = [name]
        ports.append((direction, name, width.strip() if width else "", bits))
        for bit in bits:
            port_dir[bit] = direction

    # Instances and their pin connections
    instances = []
    for match in re.finditer(r"^  (\S+) (\\\S+ |\S+) \((.*?)\n  \);", body, re.M | re.S):
        cell, name, pins_text = match.group(1), match.group(2), match.group(3)
        pins = [(pin, bits_of(expr)) for pin, expr in
                re.findall(r"\.(\w+)\((\{.*?\}|[^()]*)\)", pins_text, re.S)]
        instances.append((cell, name, pins, match.group(0)))

    # Drivers and cell loads of every net
    drivers = {}
    cell_nets = set()
    for bit, direction in port_dir.items():
        if direction == "input":
            drivers.setdefault(bit, []).append(("port", bit))
    for cell, name, pins, _ in instances:
        is_lib = LIB_CELL.fullmatch(cell)
        for pin, bits in pins:
            output = (pin in CELL_OUTPUTS) if is_lib else pin in box_outputs[cell]
            for bit in bits:
                if is_lib:
                    cell_nets.add(bit)
                if output:
                    drivers.setdefault(bit, []).append((name.strip(), pin))
    for bit, sources in drivers.items():
        if len(sources) != 1:
            sys.exit("glue_ports.py: net %s has %d drivers" % (bit, len(sources)))
    for bit in cell_nets:
        if bit not in drivers and re.fullmatch(r"\w+(\[\d+\])?", bit):
            sys.exit("glue_ports.py: net %s has no driver" % bit)

    # Glue ports: parent port bits and box pins that meet a cell
    lib_names = {n.strip() for c, n, _, _ in instances if LIB_CELL.fullmatch(c)}
    glue_ports = {}  # net -> (direction, port)
    for bit, direction in port_dir.items():
        if bit not in cell_nets:
            continue
        source = drivers[bit][0][0] if bit in drivers else ""
        # A parent output that a box drives and a cell reads enters the
        # glue as an input and leaves the glue's own output open.
        if direction == "output" and source not in lib_names:
            glue_ports[bit] = ("input", port_name(bit) + "_from_box")
        else:
            glue_ports[bit] = (direction, port_name(bit))
    for cell, name, pins, _ in instances:
        if LIB_CELL.fullmatch(cell):
            continue
        for pin, bits in pins:
            for index, bit in enumerate(bits):
                if bit not in cell_nets or bit in glue_ports:
                    continue
                label = "%s__%s" % (re.sub(r"\W", "_", name.strip().lstrip("\\")), pin)
                if len(bits) > 1:
                    label += "_%d" % (len(bits) - 1 - index)
                if pin in box_outputs[cell]:
                    glue_ports[bit] = ("input", label)
                elif drivers.get(bit, [("", "")])[0][0] in lib_names:
                    glue_ports[bit] = ("output", label)

    # Glue module
    rename = {bit: label for bit, (_, label) in glue_ports.items()}
    lines = ["module %s(%s);" % (top, ", ".join(l for _, l in glue_ports.values()))]
    for bit, (direction, label) in glue_ports.items():
        lines.append("  %s %s;" % (direction, label))
    wires = sorted(b for b in cell_nets if b not in rename)
    lines += ["  wire %s;" % net_text(b) for b in wires]
    for cell, name, pins, _ in instances:
        if not LIB_CELL.fullmatch(cell):
            continue
        conns = []
        for pin, bits in pins:
            named = [net_text(rename.get(bit, bit)) for bit in bits]
            conns.append("    .%s(%s)" % (pin, named[0] if len(named) == 1 else
                                           "{ %s }" % ", ".join(named)))
        conns = ",\n".join(conns)
        lines.append("  %s %s(\n%s\n  );" % (cell, name, conns))
    lines.append("endmodule")
    with open(glue_path, "w") as handle:
        handle.write("\n".join(lines) + "\n")

    # Rejoin: the routed glue's cells and the boxes in one flat module of the
    # parent, so that every register keeps its own name
    if routed_path:
        routed = open(routed_path).read()
        routed_header = re.search(r"module \S+\s*\(.*?\);", routed, re.S)
        routed_body = routed[routed_header.end():routed.rindex("endmodule")]
        label_bit = {label: bit for bit, (_, label) in glue_ports.items()}
        routed_body = re.sub(r"^\s*(input|output)\s[^;]*;\n", "", routed_body, flags=re.M)
        routed_body = re.sub(r"^\s*wire\s+(\w+)\s*;\n",
                             lambda m: "" if m.group(1) in label_bit else m.group(0),
                             routed_body, flags=re.M)
        routed_body = re.sub(
            r"(\\\S+\s)|\b([A-Za-z_]\w*)\b",
            lambda m: m.group(1) or net_text(label_bit.get(m.group(2), m.group(2))),
            routed_body)
        declared = set(re.findall(r"^\s*wire\s+(?:\[\d+:\d+\]\s+)?(\S+)\s*;", routed_body, re.M))
        lines = [text[:header.end()]]
        for direction, name, width, _ in ports:
            lines.append("  %s %s%s;" % (direction, width + " " if width else "", name))
        internal = {b for _, _, pins, _ in instances for _, bits in pins for b in bits
                    if b not in port_dir and re.fullmatch(r"\w+", b)}
        # An escaped name at a box pin is declared too, because an implicit
        # net with a dot in its name reads as a hierarchical reference
        internal |= {b for cell, _, pins, _ in instances if not LIB_CELL.fullmatch(cell)
                     for _, bits in pins for b in bits
                     if b not in port_dir and re.fullmatch(r"\\\S+", b)}
        lines += ["  wire %s;" % net_text(b) for b in sorted(internal - declared)]
        lines += [source for cell, _, _, source in instances if not LIB_CELL.fullmatch(cell)]
        lines += [routed_body.rstrip("\n"), "endmodule"]
        with open(joined_path, "w") as handle:
            handle.write("\n".join(lines) + "\n")

    inputs = sum(1 for d, _ in glue_ports.values() if d == "input")
    print("glue_ports: %d cells, %d inputs, %d outputs" %
          (sum(1 for c, _, _, _ in instances if LIB_CELL.fullmatch(c)), inputs,
           len(glue_ports) - inputs))


if __name__ == "__main__":
    main()

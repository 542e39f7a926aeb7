#!/usr/bin/env python3
# ============================================================================
# glue_netlist.py : glue unit cut from a netlist with black boxes
# ============================================================================

import re
import sys
from pathlib import Path

TOKEN = re.compile(
    r"\s+|/\*.*?\*/|//[^\n]*|\(\*.*?\*\)"
    r"|(?P<escaped>\\\S+)"
    r"|(?P<number>\d*'[sS]?[bBhHdDoO][0-9a-fA-FxXzZ_?]+|\d+)"
    r"|(?P<name>[A-Za-z_][A-Za-z0-9_$]*)"
    r"|(?P<punct>[\[\](){},;:.=#])",
    re.S,
)
DECLARATIONS = ("input", "output", "inout", "wire")


def tokens(text):
    found = []
    for match in TOKEN.finditer(text):
        if match.lastgroup:
            found.append(match.group(match.lastgroup))
    return found


def statements(text):
    """Split the first module of a netlist into its statements."""
    words = tokens(text)
    start = words.index("module")
    end = words.index("endmodule", start)
    body, current = [], []
    for word in words[start:end]:
        if word == ";":
            body.append(current)
            current = []
        else:
            current.append(word)
    return body


def plain(name):
    return name[1:] if name.startswith("\\") else name


def verilog_name(name):
    return name + " " if name.startswith("\\") else name


# ----------------------------------------------------------------------------
# Declarations and bit lists
# ----------------------------------------------------------------------------

def read_declarations(body):
    """Range and kind of every declared net, in order."""
    nets = {}
    for words in body:
        if not words or words[0] not in DECLARATIONS:
            continue
        kind, rest = words[0], words[1:]
        span = None
        if rest and rest[0] == "[":
            close = rest.index("]")
            msb, lsb = int(rest[1]), int(rest[3])
            span = (msb, lsb)
            rest = rest[close + 1:]
        for name in rest:
            if name == ",":
                continue
            previous = nets.get(name)
            if previous is None or previous[0] == "wire":
                nets[name] = (kind if previous is None or kind != "wire" else previous[0], span)
    return nets


def indices(span):
    msb, lsb = span
    step = -1 if msb >= lsb else 1
    return list(range(msb, lsb + step, step))


def constant_bits(number, width_hint=None):
    size, _, value = number.partition("'")
    value = value.lstrip("sS")
    base, digits = value[0].lower(), value[1:].replace("_", "").lower()
    per_digit = {"b": 1, "o": 3, "h": 4}.get(base)
    if per_digit is None:
        bits = bin(int(digits))[2:]
    else:
        bits = ""
        for digit in digits:
            if digit in "xz?":
                bits += ("x" if digit != "?" else "z") * per_digit
            else:
                bits += format(int(digit, 16), f"0{per_digit}b")
    width = int(size) if size else len(bits)
    bits = bits[-width:].rjust(width, bits[0] if bits[0] in "xz" else "0")
    return [("const", bit) for bit in bits]


def expression_bits(words, nets):
    """Bits of a connection, most significant first."""
    bits = []
    position = 0

    def term():
        nonlocal position
        word = words[position]
        position += 1
        if "'" in word:
            return constant_bits(word)
        if words[position:position + 1] == ["["]:
            high = int(words[position + 1])
            if words[position + 2] == ":":
                low = int(words[position + 3])
                position += 5
                return [(word, i) for i in indices((high, low))]
            position += 3
            return [(word, high)]
        span = nets.get(word, (None, None))[1]
        if span is None:
            return [(word, None)]
        return [(word, i) for i in indices(span)]

    if words and words[0] == "{":
        position = 1
        while words[position] != "}":
            if words[position] == ",":
                position += 1
                continue
            bits.extend(term())
    elif words:
        bits.extend(term())
    return bits


def read_instance(words, nets, variants=None):
    """Cell type, instance name and the bits of each named pin."""
    cell, position = words[0], 1

    # A box with parameters takes the name of its variant in the reference
    if words[position] == "#":
        depth, start = 0, position + 1
        while True:
            position += 1
            if words[position] == "(":
                depth += 1
            elif words[position] == ")":
                depth -= 1
                if depth == 0:
                    break
        params = frozenset(re.findall(r"\.\s*(\w+)\s*\(\s*([^\s()]+)\s*\)",
                                      " ".join(words[start:position])))
        cell = (variants or {}).get((plain(cell), params), cell)
        position += 1
    name = words[position]
    pins = {}
    position += 2
    while position < len(words) - 1:
        if words[position] == ",":
            position += 1
            continue
        pin = words[position + 1]
        depth, end = 0, position + 2
        while True:
            if words[end] == "(":
                depth += 1
            elif words[end] == ")":
                depth -= 1
                if depth == 0:
                    break
            end += 1
        pins[pin] = expression_bits(words[position + 3:end], nets)
        position = end + 1
    return cell, name, pins


def bit_text(bit):
    name, index = bit
    if name == "const":
        return f"1'b{index}"
    if index is None:
        return verilog_name(name)
    return f"{verilog_name(name)}[{index}]"


def bits_text(bits):
    if len(bits) == 1:
        return bit_text(bits[0])
    return "{ " + ", ".join(bit_text(bit) for bit in bits) + " }"


# ----------------------------------------------------------------------------
# Pin directions of cells and boxes
# ----------------------------------------------------------------------------

def lef_outputs(lef_files):
    outputs = {}
    for path in lef_files:
        macro = pin = None
        for line in Path(path).read_text().splitlines():
            words = line.split()
            if len(words) >= 2 and words[0] == "MACRO":
                macro = words[1]
                outputs.setdefault(macro, set())
            elif len(words) >= 2 and words[0] == "PIN":
                pin = words[1]
            elif len(words) >= 2 and words[0] == "DIRECTION" and macro and pin:
                if words[1] == "OUTPUT":
                    outputs[macro].add(re.sub(r"\[\d+\]$", "", pin))
    return outputs


def box_ports(boxes_file):
    """Direction and range of every port of every box."""
    ports = {}
    text = Path(boxes_file).read_text()
    for module in re.finditer(r"\bmodule\b.*?\bendmodule\b", text, re.S):
        body = statements(module.group(0))
        name = plain(body[0][1])
        declared = read_declarations(body)
        ports[name] = {plain(net): (kind, span) for net, (kind, span) in declared.items()
                       if kind in ("input", "output", "inout")}
    return ports


def box_variants(boxes_file):
    """Box name of each parameter set, from the header lines of the boxes."""
    variants = {}
    line_form = re.compile(r"^//\s*(\S+):\s*(\w+)\s*#\((.*)\)\s*$")
    for line in Path(boxes_file).read_text().splitlines():
        match = line_form.match(line.strip())
        if match:
            params = frozenset(re.findall(r"\.\s*(\w+)\s*\(\s*([^\s()]+)\s*\)", match.group(3)))
            variants[(match.group(2), params)] = match.group(1)
    return variants


def box_outputs(boxes_file):
    return {box: {pin for pin, (kind, _) in pins.items() if kind == "output"}
            for box, pins in box_ports(boxes_file).items()}


def box_pin_bits(box, instance, pin, bits, box_pins, box_names):
    """Name each bit of a box pin as instance__pin, box outputs first."""
    kind, span = box_pins.get(box, {}).get(pin, ("input", None))
    if span is None or len(bits) != len(indices(span)):
        numbers = [None] if len(bits) == 1 else list(range(len(bits) - 1, -1, -1))
    else:
        numbers = indices(span)
    leaf = f"{instance}__{pin}"
    for bit, number in zip(bits, numbers):
        rank = 0 if kind == "output" else 1
        box_names.setdefault(bit, set()).add((rank, (leaf, number)))


# ----------------------------------------------------------------------------
# Split and wrap
# ----------------------------------------------------------------------------

def port_name(bit, taken):
    name, index = bit
    base = re.sub(r"[^A-Za-z0-9_]", "_", plain(name)).strip("_") or "net"
    if index is not None:
        base = f"{base}_{index}"
    if base[0].isdigit():
        base = "n_" + base
    candidate, count = base, 1
    while candidate in taken:
        count += 1
        candidate = f"{base}_{count}"
    taken.add(candidate)
    return candidate


def split(netlist, boxes_file, lef_files, glue_name, glue_file, map_file):
    text = Path(netlist).read_text()
    body = statements(text)
    top = body[0][1]
    nets = read_declarations(body[1:])
    boxes = box_outputs(boxes_file)
    box_pins = box_ports(boxes_file)
    variants = box_variants(boxes_file)
    cells = lef_outputs(lef_files)

    glue, outside = [], []
    drivers, glue_loads, outside_refs = {}, set(), set()
    box_names = {}
    for words in body[1:]:
        if not words or words[0] in DECLARATIONS:
            continue
        if words[0] == "assign":
            equals = words.index("=")
            for bit in expression_bits(words[1:equals], nets) + expression_bits(words[equals + 1:], nets):
                outside_refs.add(bit)
            outside.append(words)
            continue
        cell, name, pins = read_instance(words, nets, variants)
        if plain(cell) in boxes:
            for pin, bits in pins.items():
                outside_refs.update(bits)
                box_pin_bits(plain(cell), plain(name), plain(pin), bits, box_pins, box_names)
            outside.append(words)
            continue
        if cell not in cells:
            sys.exit(f"glue_netlist: no LEF view names the cell {cell}")
        glue.append((cell, name, pins))
        for pin, bits in pins.items():
            for bit in bits:
                if pin in cells[cell]:
                    drivers[bit] = name
                else:
                    glue_loads.add(bit)

    # Ports of the glue: nets that glue cells share with boxes, assigns or the top's ports
    top_ports = set()
    for net, (kind, span) in nets.items():
        if kind in ("input", "output", "inout"):
            top_ports.update([(net, None)] if span is None else [(net, i) for i in indices(span)])
    glue_bits = set(drivers) | glue_loads
    port_bits = sorted(
        (bit for bit in glue_bits if bit[0] != "const" and (bit in outside_refs or bit in top_ports)),
        key=lambda bit: (plain(bit[0]), -1 if bit[1] is None else bit[1]),
    )
    taken = {plain(net) for net in nets}
    ports = {}
    # A port that meets a box takes the name of the box pin, so that the
    # unit's constraints can find it, and the top's own ports keep theirs
    for bit in port_bits:
        name = plain(bit[0]) if bit[1] is None and re.fullmatch(r"[A-Za-z_]\w*", plain(bit[0])) else None
        if bit in top_ports and name is not None:
            ports[bit] = name
        elif bit not in top_ports and bit in box_names:
            ports[bit] = port_name(min(box_names[bit])[1], taken)
        elif name is not None:
            ports[bit] = name
        else:
            ports[bit] = port_name(bit, taken)

    # Glue module
    lines = [f"module {glue_name} ("]
    lines.append(",\n".join(f"  {ports[bit]}" for bit in port_bits))
    lines.append(");")
    for bit in port_bits:
        direction = "output" if bit in drivers else "input"
        lines.append(f"  {direction} {ports[bit]};")
    internal = set()
    for _, _, pins in glue:
        for bits in pins.values():
            internal.update(bit[0] for bit in bits if bit[0] != "const" and bit not in ports)
    for net in sorted(internal):
        span = nets.get(net, (None, None))[1]
        width = "" if span is None else f"[{span[0]}:{span[1]}] "
        lines.append(f"  wire {width}{verilog_name(net)};")
    for cell, name, pins in glue:
        connections = []
        for pin, bits in pins.items():
            mapped = [(ports[bit], None) if bit in ports else bit for bit in bits]
            connections.append(f"    .{pin}({bits_text(mapped)})")
        lines.append(f"  {cell} {verilog_name(name)} (\n" + ",\n".join(connections) + "\n  );")
    lines.append("endmodule")
    Path(glue_file).write_text("\n".join(lines) + "\n")

    # Port map for the wrapper of the equivalence check
    with open(map_file, "w") as handle:
        handle.write(f"top {top}\nglue {glue_name}\n")
        for bit in port_bits:
            handle.write(f"port {ports[bit]} {bit_text(bit)}\n")
    inputs = sum(bit not in drivers for bit in port_bits)
    print(f"glue_netlist: {len(glue)} cells, {len(port_bits)} ports ({inputs} in), "
          f"{len(outside)} statements left outside")


def wrap(netlist, boxes_file, map_file, routed, out_file):
    """The block again: the routed glue's cells among the boxes and assigns.

    The glue is written flat into the top, so that its registers keep the
    names of the reference. Its own nets take the prefix glue.
    """
    boxes = box_outputs(boxes_file)
    variants = box_variants(boxes_file)
    text = Path(netlist).read_text()
    header = text[text.index("module"):]
    header = header[:header.index(";") + 1]
    body = statements(text)
    nets = read_declarations(body[1:])
    mapping = Path(map_file).read_text().splitlines()
    top = mapping[0].split()[1]
    ports = {}
    for line in mapping[2:]:
        _, port, net = line.split(" ", 2)
        ports[port] = expression_bits(tokens(net), nets)[0]

    lines = [header]
    for words in body[1:]:
        if words and words[0] in DECLARATIONS:
            lines.append("  " + " ".join(verilog_name(word) if word.startswith("\\") else word
                                         for word in words) + ";")
    for words in body[1:]:
        if not words or words[0] in DECLARATIONS:
            continue
        if words[0] == "assign":
            equals = words.index("=")
            lines.append(f"  assign {bits_text(expression_bits(words[1:equals], nets))} = "
                         f"{bits_text(expression_bits(words[equals + 1:], nets))};")
            continue
        cell, name, pins = read_instance(words, nets, variants)
        if plain(cell) not in boxes:
            continue
        connections = [f"    .{verilog_name(pin)}({bits_text(bits)})" for pin, bits in pins.items()]
        lines.append(f"  {cell} {verilog_name(name)} (\n" + ",\n".join(connections) + "\n  );")

    # Routed glue, its ports on the top's nets
    routed_body = statements(Path(routed).read_text())
    routed_nets = read_declarations(routed_body[1:])

    def outside(bit):
        name, index = bit
        if name == "const":
            return bit
        if index is None and plain(name) in ports:
            return ports[plain(name)]
        return ("\\glue." + plain(name), index)

    for net, (kind, span) in routed_nets.items():
        if kind == "wire" and plain(net) not in ports:
            width = "" if span is None else f"[{span[0]}:{span[1]}] "
            lines.append(f"  wire {width}\\glue.{plain(net)} ;")
    cells = 0
    for words in routed_body[1:]:
        if not words or words[0] in DECLARATIONS:
            continue
        if words[0] == "assign":
            equals = words.index("=")
            left = [outside(bit) for bit in expression_bits(words[1:equals], routed_nets)]
            right = [outside(bit) for bit in expression_bits(words[equals + 1:], routed_nets)]
            lines.append(f"  assign {bits_text(left)} = {bits_text(right)};")
            continue
        cell, name, pins = read_instance(words, routed_nets)
        connections = [f"    .{pin}({bits_text([outside(bit) for bit in bits])})"
                       for pin, bits in pins.items()]
        lines.append(f"  {cell} {verilog_name(name)} (\n" + ",\n".join(connections) + "\n  );")
        cells += 1
    lines.append("endmodule")
    Path(out_file).write_text("\n".join(lines) + "\n")
    print(f"glue_netlist: {top} with {cells} routed glue cells in {out_file}")


def main():
    if sys.argv[1] == "split":
        netlist, boxes_file, glue_name, glue_file, map_file = sys.argv[2:7]
        split(netlist, boxes_file, sys.argv[7:], glue_name, glue_file, map_file)
    elif sys.argv[1] == "wrap":
        wrap(*sys.argv[2:7])
    else:
        sys.exit("usage: glue_netlist.py split|wrap ...")


if __name__ == "__main__":
    main()

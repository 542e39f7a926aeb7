# ============================================================================
# bsk_regs.py : register map from the C header and the datasheet
# ============================================================================

import os
import re

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
HEADER = os.path.join(ROOT, "sw", "bsk_regs.h")
DATASHEET = os.path.join(ROOT, "doc", "interface.rst")

DEFINE = re.compile(r"^#define\s+(BSK_\w+)(\((\w+)\))?\s+(.+?)\s*$")
NUMBER = re.compile(r"\b(0[xX][0-9a-fA-F]+|\d+)[uU]?\b")
MAP_ROW = re.compile(r"^(0x[0-9A-Fa-f]+)(?: \+ (0x40q|4w|4n))?\s+([\w.]+)\s+(RO|RW|W1C|WO|CMD|RO/W1C)"
                     r"\s+(0x[0-9A-Fa-f]+|\d+|see below)\s")

# ============================================================================
# C header
# ============================================================================


class Header:
    """#define constants of the header, with one-argument macros as functions."""

    def __init__(self, path=HEADER):
        self.constants = {}
        self.macros = {}
        with open(path) as handle:
            lines = handle.read().replace("\\\n", " ").split("\n")
        for line in lines:
            match = DEFINE.match(line.strip())
            if not match:
                continue
            name, _, argument, body = match.groups()
            body = body.split("//")[0].strip()
            if argument:
                self.macros[name] = (argument, body)
                continue
            value = self.evaluate(body)
            if value is not None:
                self.constants[name] = value

    def evaluate(self, body, binding=None):
        text = body.replace("(uint32_t)", "").replace("(uint64_t)", "")
        text = NUMBER.sub(lambda match: match.group(1), text)
        for name in sorted(self.constants, key=len, reverse=True):
            text = re.sub(rf"\b{name}\b", str(self.constants[name]), text)
        for name, value in (binding or {}).items():
            text = re.sub(rf"\b{name}\b", str(value), text)
        if not re.fullmatch(r"[0-9xXa-fA-F\s()<>|&~+*-]+", text):
            return None
        return eval(text, {"__builtins__": {}})

    def __getitem__(self, name):
        return self.constants["BSK_" + name]

    def call(self, name, value):
        argument, body = self.macros["BSK_" + name]
        result = self.evaluate(body, {argument: value})
        if result is None:
            raise ValueError(f"macro BSK_{name} of the header does not evaluate")
        return result

    def registers(self):
        """Global registers by offset, as named in the header."""
        table = {}
        for name, value in self.constants.items():
            if name.startswith("BSK_REG_") and not name.endswith("_BASE"):
                table[value] = name[len("BSK_REG_"):]
        for word in range(8):
            table[self.call("REG_FAULT_LAST", word)] = f"FAULT_LAST{word}"
        for counter in range(self["PERF_COUNTERS"]):
            table[self.call("REG_PERF", counter)] = f"PERF{counter}"
        return table

    def queue_registers(self):
        return {value: name[len("BSK_QREG_"):] for name, value in self.constants.items()
                if name.startswith("BSK_QREG_")}

# ============================================================================
# Datasheet register map
# ============================================================================


def datasheet_map(path=DATASHEET):
    """(offset, name, type, reset) rows of the global and queue register tables."""
    rows = {"global": [], "queue": []}
    section = None
    with open(path) as handle:
        for line in handle:
            if line.startswith("Global Registers"):
                section = "global"
            elif line.startswith("Queue Registers"):
                section = "queue"
            elif line.startswith("Writes While Jobs Run") or line.startswith("Reset"):
                section = None if section == "queue" else section
            match = MAP_ROW.match(line)
            if section and match:
                offset, repeat, name, access, reset = match.groups()
                if repeat == "0x40q":
                    continue
                reset = None if reset == "see below" else int(reset, 0)
                rows[section].append((int(offset, 16), repeat, name, access, reset))
    return rows


def field_table(heading, path=DATASHEET):
    """{field: mask} of the first bit table after a heading of the datasheet."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    starts = [number for number, line in enumerate(lines) if line.startswith(heading)]
    if not starts:
        return {}
    start = starts[0]
    rules = 0
    fields = {}
    for line in lines[start + 1:]:
        if line.startswith("====="):
            rules += 1
            if rules == 3:
                break
            continue
        match = re.match(r"^(\d+)(?::(\d+))?\s+(\w+)", line)
        if rules == 2 and match:
            high = int(match.group(1))
            low = int(match.group(2)) if match.group(2) else high
            if high < low:
                high, low = low, high
            fields[match.group(3)] = ((1 << (high + 1)) - 1) & ~((1 << low) - 1)
    return fields


def expand(rows):
    table = {}
    for offset, repeat, name, access, reset in rows:
        span = re.match(r"^(\w*?)(\d+)\.\.(\d+)$", name)
        if repeat in ("4w", "4n") and span:
            prefix, first, last = span.group(1), int(span.group(2)), int(span.group(3))
            for index in range(first, last + 1):
                table[offset + 4 * (index - first)] = (f"{prefix}{index}", access, reset)
        else:
            table[offset] = (name, access, reset)
    return table

# ============================================================================
# Cross-check
# ============================================================================


def reset_values(header, large=False):
    """Reset values that the header names. Every other register resets to 0."""
    values = {
        "ID": header["ID_VALUE"],
        "BUILD": header["BUILD_VALUE_LARGE" if large else "BUILD_VALUE_SMALL"],
    }
    for name in ("RDLIMIT", "BURSTCAP", "FLAGS", "POOL", "WEIGHTS"):
        values[f"SET_{name}"] = header[f"{name}_RESET"]
        values[f"ACT_{name}"] = header[f"{name}_RESET"]
    return values


def compare(header=None, path=DATASHEET):
    """Differences between the header and the datasheet, one line each."""
    header = header or Header()
    sheet = datasheet_map(path)
    differences = []
    resets = reset_values(header)
    for label, ours, theirs in (("global", header.registers(), expand(sheet["global"])),
                                ("queue", header.queue_registers(), expand(sheet["queue"]))):
        for offset in sorted(set(ours) | set(theirs)):
            if offset not in theirs:
                differences.append(f"{label} 0x{offset:03X} {ours[offset]}: not in the datasheet")
                continue
            name, _, reset = theirs[offset]
            if offset not in ours:
                differences.append(f"{label} 0x{offset:03X} {name}: not in the header")
                continue
            if ours[offset] != name:
                differences.append(f"{label} 0x{offset:03X}: header {ours[offset]}, datasheet {name}")
            expected = resets.get(name, 0)
            if reset is not None and reset != expected:
                differences.append(f"{label} {name}: header reset 0x{expected:X}, "
                                   f"datasheet 0x{reset:X}")

    # Bit fields that the header names
    checks = (
        ("IRQ_CAUSE and IRQ_ENABLE", "IRQ_", {"completion": "IRQ_COMPLETION_MASK"}),
        ("The fields of QCTRL are given in the following table.", "QCTRL_", {}),
        ("The fields of QSTATUS are given in the following table.", "QSTATUS_", {}),
        ("The fields of BUILD are given in the following table. The register reads", "BUILD_",
         {"group": "BUILD_GROUP_MASK", "clusters": "BUILD_CLUSTERS_MASK",
          "read_ports": "BUILD_RD_PORTS_MASK", "version": "BUILD_VERSION_MASK"}),
    )
    for heading, prefix, names in checks:
        fields = field_table(heading, path)
        if not fields:
            differences.append(f"datasheet table after '{heading}' not found")
        for field, mask in fields.items():
            if field == "reserved":
                continue
            name = names.get(field, prefix + field.upper())
            if "BSK_" + name not in header.constants:
                differences.append(f"field {field}: BSK_{name} not in the header")
            elif header[name] != mask:
                differences.append(f"field {field}: header 0x{header[name]:X}, datasheet 0x{mask:X}")
        if prefix == "IRQ_":
            used = sum(mask for field, mask in fields.items() if field != "reserved")
            if header["IRQ_ALL"] != used:
                differences.append(f"IRQ_ALL: header 0x{header['IRQ_ALL']:X}, datasheet 0x{used:X}")

    # Record codes
    for heading, prefix in (("The status codes are given in the following table.", "STATUS_"),
                            ("The causes, their sources and the failing address", "CAUSE_")):
        codes = field_table(heading, path)
        if not codes:
            differences.append(f"datasheet table after '{heading}' not found")
        for name, mask in codes.items():
            code = mask.bit_length() - 1
            if "BSK_" + prefix + name not in header.constants:
                differences.append(f"code {name}: BSK_{prefix}{name} not in the header")
            elif header[prefix + name] != code:
                differences.append(f"code {name}: header {header[prefix + name]}, datasheet {code}")
    with open(path) as handle:
        sources = re.findall(r"(\d) (command|fetch|translator|append|writeback)", handle.read())
    names = {"command": "CMD", "translator": "XLATE"}
    for code, name in sources:
        constant = "SOURCE_" + names.get(name, name.upper())
        if header[constant] != int(code):
            differences.append(f"source {name}: header {header[constant]}, datasheet {code}")
    return differences


if __name__ == "__main__":
    found = compare()
    for line in found:
        print(line)
    print(f"bsk_regs: {len(found)} differences between the header and the datasheet")

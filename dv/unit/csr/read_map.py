"""Expand the register summary table of the register map and check the C header against it."""

import os
import re
import sys

COLUMNS = ["Register", "Offset", "Count", "Stride", "Reset", "Access", "Write mask"]


def summary_rows(text):
    lines = text.splitlines()
    for index, line in enumerate(lines):
        if line.startswith("Register") and "Write mask" in line:
            rows = []
            for row in lines[index + 2:]:
                if row.startswith("="):
                    return rows
                rows.append(row.split())
    raise SystemExit("read_map: no register summary table found")


def header_macros(path):
    macros = {}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            match = re.match(r"#define (PBD_\w+)(\(([\w, ]*)\))?\s+(.+)$", line.strip())
            if match:
                arguments = [a.strip() for a in match.group(3).split(",")] if match.group(2) else []
                macros[match.group(1)] = (arguments, re.sub(r"(0x[0-9A-Fa-f]+|\d+)u", r"\1",
                                                            match.group(4)))
    return macros


def header_offset(macros, name, element, count):
    """Offset the C header gives for one register of the map, or None if it has none."""
    tap = re.fullmatch(r"MF_TAP(\d+)", name)
    if tap:
        name, element, count = "MF_TAP", int(tap.group(1)), 2
    macro = macros.get("PBD_" + name)
    if macro is None:
        return None
    arguments, body = macro
    if count == 1:
        return eval(body) if not arguments else None
    values = [element] if len(arguments) == 1 else [element // 8, element % 8]
    return eval(body, {}, dict(zip(arguments, values)))


def main():
    source, folder = sys.argv[1], sys.argv[2]
    os.makedirs(folder, exist_ok=True)
    with open(source, encoding="utf-8") as handle:
        rows = summary_rows(handle.read())
    header = os.path.join(os.path.dirname(source), "..", "sw", "pbd_regs.h")
    macros = header_macros(header)
    mismatches = 0
    output = []
    for fields in rows:
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"read_map: cannot parse row {fields}")
        name, offset, count, stride, reset, access, mask = fields
        for element in range(int(count)):
            address = int(offset, 16) + element * int(stride)
            reset_value = "-" if reset == "input" else reset[2:]
            label = name if int(count) == 1 else f"{name}[{element}]"
            output.append(f"{label} {address:04x} {reset_value} {access} {mask[2:]}")
            header_value = header_offset(macros, name, element, int(count))
            if header_value != address:
                print(f"read_map: {label} at {address:#06x}, C header gives {header_value}")
                mismatches += 1
    if mismatches:
        raise SystemExit(f"read_map: {mismatches} registers differ from {header}")
    path = os.path.join(folder, "registers.txt")
    with open(path, "w", encoding="ascii") as handle:
        handle.write(f"{len(output)}\n" + "\n".join(output) + "\n")
    print(f"read_map: {len(output)} registers from {source} -> {path}")


if __name__ == "__main__":
    main()

"""Compare include/esn_regs.h and the register table of the header test with doc/interface.rst."""

import argparse
import pathlib
import re
import sys

DEFINE = re.compile(r"^#define\s+(ESN_\w+)\s+(.+?)\s*(?:/\*.*)?$")
ROW = re.compile(r"^(0x[0-9A-Fa-f]{3})\s+``(\w+)``(?:\.\.)?\s+(RO|RW|W1C|W)\s+(\S+)\s*(.*)$")
TABLE_ENTRY = re.compile(r'\{"(\w+)",\s*(ESN_REG_\w+(?:\([^)]*\))?),\s*(\w+),\s*ACCESS_(\w+),\s*(\d)\}')
BIT = re.compile(r"bit (\d+) ``(\w+)``")
BITS = re.compile(r"\[(\d+):(\d+)\] ``(\w+)``")

# Registers whose bits the header names with another prefix
FIELD_PREFIX = {
    "CTRL": "ESN_CTRL_",
    "STATUS": "ESN_STATUS_",
    "IRQ_STATUS": "ESN_IRQ_",
    "BIN_CTRL": "ESN_BIN_CTRL_",
    "BIN_STATUS": "ESN_BIN_STATUS_",
    "BIN_SHAPE": "ESN_BIN_SHAPE_",
    "RES_INFO": "ESN_RES_INFO_",
    "RES_ERROR": "ESN_RES_ERROR_",
}
# Field names of the interface that the header spells differently
FIELD_NAME = {("BIN_STATUS", "t"): "T", ("RES_INFO", "ERR_CODE"): "ERR"}
# Fields that the interface names in plain words
PLAIN_BITS = [("BIN_STATUS", re.compile(r"bit (\d+) set being filled"), "SET"),
              ("RES_ERROR", re.compile(r"bits \[(\d+):(\d+)\] code of"), "CODE")]


def header_values(path):
    """Every object-like #define of the header, evaluated"""
    text = pathlib.Path(path).read_text()
    lines = text.replace("\\\n", " ").split("\n")
    raw = {}
    for line in lines:
        match = DEFINE.match(line.strip())
        if match and "(" not in match.group(1):
            raw[match.group(1)] = match.group(2)
    values = {}

    def evaluate(name, depth=0):
        if name in values:
            return values[name]
        expression = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u(ll)?\b", r"\1", raw[name])
        expression = re.sub(r"\(unsigned\)", "", expression)
        for other in re.findall(r"\bESN_\w+\b", expression):
            if other not in raw or depth > 8:
                raise KeyError(other)
            expression = re.sub(rf"\b{other}\b", str(evaluate(other, depth + 1)), expression)
        values[name] = eval(expression, {"__builtins__": {}})
        return values[name]

    for name in raw:
        try:
            evaluate(name)
        except (KeyError, SyntaxError, NameError):
            pass
    return values


def interface_registers(path):
    """Rows of the register tables: offset, type, reset and the text of the meaning column"""
    rows = {}
    current = None
    for line in pathlib.Path(path).read_text().split("\n"):
        match = ROW.match(line)
        if match:
            offset, name, access, reset, meaning = match.groups()
            current = name
            rows[name] = {"offset": int(offset, 16), "access": access, "reset": reset, "meaning": meaning}
        elif current and line.startswith(" " * 20) and line.strip():
            rows[current]["meaning"] += " " + line.strip()
        else:
            current = None
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--header", required=True)
    parser.add_argument("--interface", required=True)
    parser.add_argument("--table", required=True, help="the C register table of the header test")
    args = parser.parse_args()

    header = header_values(args.header)
    rows = interface_registers(args.interface)
    table = TABLE_ENTRY.findall(pathlib.Path(args.table).read_text())
    errors = []
    checked = 0
    if not rows or not table:
        errors.append(f"nothing parsed: {len(rows)} interface rows, {len(table)} table entries")

    # Offsets of the header against the interface
    spu_busy = header.get("ESN_NUM_SPUS", 0)
    for name, row in rows.items():
        if name == "SPU_BUSY0":
            for index in range(spu_busy):
                expected = row["offset"] + 4 * index
                if not any(entry[0] == f"SPU_BUSY{index}" for entry in table):
                    errors.append(f"SPU_BUSY{index} is not in the register table of the test")
            continue
        macro = f"ESN_REG_{name}"
        if macro not in header:
            errors.append(f"{name} at 0x{row['offset']:03x} has no {macro} in the header")
        elif header[macro] != row["offset"]:
            errors.append(f"{macro} is 0x{header[macro]:03x}, the interface gives 0x{row['offset']:03x}")
        checked += 1
    for macro in header:
        if macro.startswith("ESN_REG_") and not re.search(r"_(FIRST|LAST|RESET)$", macro):
            if macro[len("ESN_REG_"):] not in rows:
                errors.append(f"{macro} names no register of the interface")

    # Reset values of the header against the interface
    for name, row in rows.items():
        macro = f"ESN_REG_{'SPU_BUSY' if name == 'SPU_BUSY0' else name}_RESET"
        documented = row["reset"]
        if not (documented.startswith("0x") or documented.isdigit()):
            errors.append(f"{name}: the interface gives reset '{documented}', which is not a number")
        elif macro not in header:
            errors.append(f"{name} has no reset value {macro} in the header")
        elif header[macro] != int(documented, 0):
            errors.append(f"{macro} is 0x{header[macro]:x}, the interface gives {documented}")
        checked += 1
    for macro in header:
        if macro.startswith("ESN_REG_") and macro.endswith("_RESET"):
            name = macro[len("ESN_REG_"):-len("_RESET")]
            if name not in rows and not (name == "SPU_BUSY" and "SPU_BUSY0" in rows):
                errors.append(f"{macro} is the reset value of no register of the interface")

    # Reset values and types of the test's table against the interface
    for name, macro, reset, access, sensor_only in table:
        base = "SPU_BUSY0" if name.startswith("SPU_BUSY") else name
        if base not in rows:
            errors.append(f"{name} of the test table is not in the interface")
            continue
        row = rows[base]
        wanted = f"ESN_REG_{'SPU_BUSY' if base == 'SPU_BUSY0' else name}_RESET"
        if reset != wanted:
            errors.append(f"{name}: the test takes its reset value from {reset}, not the header's {wanted}")
        if access != row["access"]:
            errors.append(f"{name}: the test takes {access}, the interface {row['access']}")
        sensor = row["offset"] >= 0x100
        if sensor != (sensor_only == "1"):
            errors.append(f"{name}: sensor-only flag {sensor_only} for offset 0x{row['offset']:03x}")
        checked += 1
    named = {entry[0] for entry in table}
    for name in rows:
        if name != "SPU_BUSY0" and name not in named:
            errors.append(f"{name} of the interface is not in the register table of the test")

    # Bit fields named in the meaning column
    for name, prefix in FIELD_PREFIX.items():
        meaning = rows.get(name, {}).get("meaning", "")
        for position, field in BIT.findall(meaning):
            field = FIELD_NAME.get((name, field), field)
            macro = prefix + field
            if header.get(macro) != 1 << int(position):
                errors.append(f"{name}.{field} is bit {position}, the header's {macro} is {header.get(macro)}")
            checked += 1
        for high, low, field in BITS.findall(meaning):
            field = FIELD_NAME.get((name, field), field)
            width_mask = (1 << (int(high) - int(low) + 1)) - 1
            shift = header.get(prefix + field + "_SHIFT")
            mask = header.get(prefix + field + "_MASK")
            if shift is None and mask is not None:
                shift = 0
            if shift != int(low) or mask != width_mask:
                errors.append(f"{name}.{field} is bits [{high}:{low}], the header gives shift {shift} mask {mask}")
            checked += 1

    for name, pattern, field in PLAIN_BITS:
        match = pattern.search(rows.get(name, {}).get("meaning", ""))
        if not match:
            errors.append(f"{name}: the interface no longer words its {field} field as expected")
            continue
        prefix = FIELD_PREFIX[name]
        if len(match.groups()) == 1:
            if header.get(prefix + field) != 1 << int(match.group(1)):
                errors.append(f"{name}.{field} is bit {match.group(1)}, the header gives {header.get(prefix + field)}")
        else:
            high, low = int(match.group(1)), int(match.group(2))
            if header.get(prefix + field + "_MASK") != ((1 << (high - low + 1)) - 1) << low:
                errors.append(f"{name}.{field} is bits [{high}:{low}], the header's mask is "
                              f"{header.get(prefix + field + '_MASK')}")
        checked += 1

    # Release byte of ID
    id_value = int(rows.get("ID", {}).get("reset", "0"), 0)
    if header.get("ESN_ID_VALUE") != id_value or header.get("ESN_ID_RELEASE") != id_value & 0xFF:
        errors.append(f"ID resets to 0x{id_value:08x}, the header gives {header.get('ESN_ID_VALUE')} and release "
                      f"{header.get('ESN_ID_RELEASE')}")

    for error in errors:
        print(f"regs-header: {error}")
    print(f"regs-header: {checked} registers and fields compared, {len(errors)} mismatches")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())

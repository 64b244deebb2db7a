#!/usr/bin/env python3
"""Extract the register map from the C header for the header testbench.

Usage: check_header.py HEADER PKG BUILD OUT_SVH

Checks the header on its own (aligned unique offsets, masks that match their
shifts and do not overlap, reset values inside their fields), matches every
register with an address of the package PKG and back, then writes an SV
include with every register, its reset value for BUILD (ent or cli), every
header define and the checks of the codes and addresses against the package.
"""

import re
import sys

DEFINE = re.compile(r"^#define\s+(KS_LDPC_\w+)\s+(0x[0-9A-Fa-f]+|[0-9]+)u?\s*$")
ADDR = re.compile(r"^\s*localparam\s+logic\s+\[ApbAddrW-1:0\]\s+(Addr\w+)\s*=\s*12'h([0-9A-Fa-f]+);")
MEMBER = re.compile(r"^\s*(\w+)\s*=\s*[0-9]+'[bdh][0-9A-Fa-f_]+,?\s*$")
GUARD = re.compile(r"^#(ifndef|define|endif)\s*(/\*.*\*/)?\s*(KS_LDPC_REGS_H)?\s*(/\*.*\*/)?\s*$")

# Header prefixes of constants and the ks_pkg enum prefixes they may match,
# the first prefix that names an enum member being taken
CONSTANT_GROUPS = [
    ("KS_LDPC_ERR_", ["Err"]),
    ("KS_LDPC_CPL_STATUS_", ["Status"]),
    ("KS_LDPC_CPL_STEP_", ["Step"]),
    ("KS_LDPC_DESC_CAUSE_", ["DescBad", "Desc"]),
    ("KS_LDPC_PROG_STATUS_", ["Prog"]),
    ("KS_LDPC_REFRESH_REASON_", ["Reason"]),
]


def camel(words):
    return "".join(w.capitalize() for w in words.lower().split("_"))


def main():
    if len(sys.argv) != 5:
        print("usage: check_header.py HEADER PKG BUILD OUT_SVH")
        return 2
    header, pkg, build, out_svh = sys.argv[1:]
    suffix = "_RESET_" + build.upper()

    passed = 0
    failed = 0

    def result(ok, what):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
            print("FAIL header: " + what)

    # Parse every define, failing on any line that is not understood
    defines = {}
    in_comment = False
    for number, line in enumerate(open(header, encoding="ascii"), 1):
        text = line.strip()
        if in_comment:
            in_comment = "*/" not in text
            continue
        if not text or (text.startswith("/*") and text.endswith("*/")):
            continue
        if text.startswith("/*"):
            in_comment = True
            continue
        match = DEFINE.match(text)
        if match:
            name, value = match.groups()
            if name in defines:
                result(False, f"line {number}: {name} defined twice")
            defines[name] = int(value, 0)
            continue
        if GUARD.match(text):
            continue
        result(False, f"line {number}: cannot parse '{text}'")

    # Collect the registers and their reset values for this build
    registers = []
    for name, offset in defines.items():
        if not name.endswith("_OFFSET"):
            continue
        reg = name[: -len("_OFFSET")]
        if reg + "_RESET" in defines:
            reset = defines[reg + "_RESET"]
        elif reg + suffix in defines:
            reset = defines[reg + suffix]
        else:
            result(False, f"{reg} has no reset value for build {build}")
            continue
        registers.append((reg, offset, reset))
    result(len(registers) > 0, "no registers found")
    print(f"header: {len(registers)} registers for build {build}")

    # Match the registers with the package addresses both ways
    addresses = {}
    members = set()
    for line in open(pkg, encoding="ascii"):
        match = ADDR.match(line)
        if match:
            addresses[match.group(1)] = int(match.group(2), 16)
        match = MEMBER.match(line)
        if match:
            members.add(match.group(1))
    result(len(addresses) > 0, f"no register addresses found in {pkg}")
    address_checks = []
    for reg, offset, _ in registers:
        base = "Addr" + camel(reg[len("KS_LDPC_"):])
        names = [n for n in (base, base + "Base") if n in addresses]
        result(len(names) == 1, f"{reg} has no address in the package")
        if names:
            address_checks.append((reg + "_OFFSET", names[0], offset))
    matched = {name for _, name, _ in address_checks}
    for name in addresses:
        result(name in matched, f"package address {name} has no register in the header")

    # Expand register arrays into their registers
    expanded = []
    for reg, offset, reset in registers:
        count = defines.get(reg + "_COUNT", 1)
        result(count >= 1, f"{reg}_COUNT is zero")
        for i in range(count):
            name = f"{reg}[{i}]" if reg + "_COUNT" in defines else reg
            expanded.append((name, offset + 4 * i, reset))
    registers = expanded
    print(f"header: {len(registers)} registers with the arrays expanded")

    # Check offsets
    offsets = [offset for _, offset, _ in registers]
    result(len(set(offsets)) == len(offsets), "duplicate offsets")
    for reg, offset, reset in registers:
        result(offset % 4 == 0 and offset < 0x1000, f"{reg} offset 0x{offset:x} not a word in the window")

    # Check the fields of each register against its reset value
    for reg, offset, reset in registers:
        reg = reg.split("[")[0]
        union = 0
        fields = [n[len(reg) + 1 : -len("_MASK")] for n in defines
                  if n.startswith(reg + "_") and n.endswith("_MASK")
                  and (n[: -len("_MASK")] + "_SHIFT") in defines]
        for field in fields:
            mask = defines[f"{reg}_{field}_MASK"]
            shift = defines[f"{reg}_{field}_SHIFT"]
            result(mask != 0 and (mask >> shift) & 1 == 1 and mask & ((1 << shift) - 1) == 0,
                   f"{reg}_{field} mask 0x{mask:x} does not start at bit {shift}")
            result(union & mask == 0, f"{reg}_{field} overlaps another field")
            union |= mask
        if fields:
            result(reset & ~union == 0, f"{reg} reset 0x{reset:x} has bits outside its fields")

    # Write the expected values for the testbench
    constants = []
    for prefix, enum_prefixes in CONSTANT_GROUPS:
        group = [(n, v) for n, v in defines.items() if n.startswith(prefix)]
        result(len(group) > 0, f"no constants named {prefix}*")
        for name, value in group:
            candidates = [p + camel(name[len(prefix):]) for p in enum_prefixes]
            found = [c for c in candidates if c in members]
            result(len(found) > 0, f"{name} matches no enum member of the package ({candidates})")
            if found:
                constants.append((name, found[0], value))

    with open(out_svh, "w", encoding="ascii") as out:
        out.write(f"localparam int unsigned NumRegs = {len(registers)};\n")
        out.write("localparam logic [11:0] RegOffset[NumRegs] = '{\n")
        out.write(",\n".join(f"  12'h{o:03x}" for _, o, _ in registers) + "\n};\n")
        out.write("localparam logic [31:0] RegReset[NumRegs] = '{\n")
        out.write(",\n".join(f"  32'h{r:08x}" for _, _, r in registers) + "\n};\n")
        out.write("localparam string RegName[NumRegs] = '{\n")
        out.write(",\n".join(f'  "{n}"' for n, _, _ in registers) + "\n};\n")
        for name, value in defines.items():
            out.write(f"localparam logic [31:0] {name} = 32'h{value:08x};\n")
        out.write("task automatic check_constants();\n")
        for name, enum_name, value in constants:
            out.write(f'  check_constant("{name}", 32\'({enum_name}), 32\'h{value:x});\n')
        for name, addr_name, value in address_checks:
            out.write(f'  check_constant("{name}", 32\'({addr_name}), 32\'h{value:x});\n')
        out.write("endtask\n")

    print(f"header {build}: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
import pathlib
import re
import subprocess
import sys

root = pathlib.Path(__file__).resolve().parents[3]
build = root / "build" / "ctrl"
build.mkdir(parents=True, exist_ok=True)
lines = (root / "doc" / "interface.rst").read_text().splitlines()
failures = []


def section(title):
    """Lines of a subsection of the interface note, up to the next heading."""
    for start, line in enumerate(lines[:-1]):
        if line == title and re.match(r"^[~-]{3,}$", lines[start + 1]):
            body = []
            for index in range(start + 2, len(lines) - 1):
                if re.match(r"^[~-]{3,}$", lines[index + 1]) and lines[index].strip():
                    break
                body.append(lines[index])
            return body
    failures.append(f"no section {title}")
    return []


def field_mask(high, low):
    return ((1 << (high - low + 1)) - 1) << low


def parse_bits(text):
    match = re.match(r"^\[(\d+):(\d+)\]$", text)
    if match:
        return int(match.group(1)), int(match.group(2))
    return int(text), int(text)


checks = []


def expect(macro, value, name):
    checks.append(f'_Static_assert(({macro}) == 0x{value:X}u, "{name}");')


# REGISTER ADDRESSES
rows = []
for line in lines:
    match = re.match(r"^(0x[0-9A-F]{4})\s+([A-Z0-9_]+)\s", line)
    if match and "*" not in line.split()[1]:
        rows.append((int(match.group(1), 16), match.group(2), line))

for address, name, _ in rows:
    ring = re.match(r"RING([01])_(\w+)", name)
    macro = f"KFS_RING_{ring.group(2)}({ring.group(1)})" if ring else f"KFS_{name}"
    expect(macro, address, name)
address_checks = len(checks)
if address_checks < 60:
    failures.append(f"only {address_checks} registers found in the interface note")

# COMMAND, STATUS AND INTERRUPT BITS
# The identification section holds the CONTROL table and, after its STATUS:
# line, the STATUS table.
bit_rows = {"KFS_CONTROL_": [], "KFS_STATUS_": [], "KFS_IRQ_": []}
prefix = "KFS_CONTROL_"
for line in section("Identification and control"):
    if line.startswith("STATUS:"):
        prefix = "KFS_STATUS_"
    match = re.match(r"^(\d+)\s+([A-Z0-9_]+)\s{2,}", line)
    if match:
        bit_rows[prefix].append((int(match.group(1)), match.group(2)))
for line in section("Interrupts"):
    match = re.match(r"^(\d+)\s+([A-Z0-9_]+)\s{2,}", line)
    if match:
        bit_rows["KFS_IRQ_"].append((int(match.group(1)), match.group(2)))
for prefix, least in (("KFS_CONTROL_", 5), ("KFS_STATUS_", 12), ("KFS_IRQ_", 12)):
    if len(bit_rows[prefix]) < least:
        failures.append(f"{len(bit_rows[prefix])} bits found for {prefix}")
    for bit, name in bit_rows[prefix]:
        expect(prefix + name, 1 << bit, f"{name} bit")
expect("KFS_IRQ_ALL", sum(1 << bit for bit, _ in bit_rows["KFS_IRQ_"]), "IRQ_ALL")

# STATISTICS
stat_rows = [row for row in rows if row[1].startswith("STAT_")]
expect("KFS_STAT_COUNT", len(stat_rows), "STAT_COUNT")

# TRANSIENT SEARCH REGISTERS
search = section("Transient search")
search_text = " ".join(search)
status_fields = 0
for line in search:
    match = re.match(r"^(\d+|\[\d+:\d+\])\s+(SEARCHING|REFUSED|REASON)\s", line)
    if match:
        high, low = parse_bits(match.group(1))
        name = match.group(2)
        if high == low:
            expect(f"KFS_SEARCH_STATUS_{name}", 1 << low, f"SEARCH_STATUS.{name}")
        else:
            expect(f"KFS_SEARCH_STATUS_{name}_SHIFT", low, f"SEARCH_STATUS.{name} shift")
            expect(f"KFS_SEARCH_STATUS_{name}_MASK", field_mask(high, low), f"SEARCH_STATUS.{name} mask")
        status_fields += 1
if status_fields != 3:
    failures.append(f"{status_fields} SEARCH_STATUS fields found")

codes = re.search(r"The codes are those of\s+``kfs_search_reason_e``:\s*(.*?)\.", search_text)
reasons = re.findall(r"(\d+) ([A-Z]+)", codes.group(1)) if codes else []
if len(reasons) != 7:
    failures.append(f"{len(reasons)} refusal reasons found")
for code, name in reasons:
    expect(f"KFS_SEARCH_REASON_{name}", int(code), f"reason {name}")

candidate_fields = {"bits [47:32]": "SPECTRUM_HI", "trial": "TRIAL", "merged": "MERGED",
                    "sigma": "SIGMA", "width": "WIDTH"}
found = 0
for line in search:
    match = re.match(r"^CANDIDATE_DATA([0-3])\s+\[(\d+):(\d+)\]\s+(.*)$", line)
    if not match:
        continue
    high, low = int(match.group(2)), int(match.group(3))
    for key, name in candidate_fields.items():
        if key in match.group(4):
            expect(f"KFS_CANDIDATE_{name}_MASK", field_mask(high, low), f"candidate {name} mask")
            if low:
                expect(f"KFS_CANDIDATE_{name}_SHIFT", low, f"candidate {name} shift")
            found += 1
if found != len(candidate_fields):
    failures.append(f"{found} candidate fields found")

for _, name, line in rows:
    if name in ("SEARCH_CURVE_COUNT", "CANDIDATE_LEVEL"):
        bits = re.search(r"\[(\d+):(\d+)\]", line)
        expect(f"KFS_{name}_MASK", field_mask(int(bits.group(1)), int(bits.group(2))), f"{name} mask")

# SEARCH SHADOW FIELDS
shadow = {}
for line in section("Shadow registers"):
    match = re.match(r"^(SEARCH_\w+)\s+\[(\d+)(?::(\d+))?\]\s+``(search_\w+)``.*?\s(0x[0-9A-F]+|\d+)$", line)
    if match:
        register, field = match.group(1), match.group(4)
        high, reset = int(match.group(2)), int(match.group(5), 0)
        low = int(match.group(3)) if match.group(3) else high
        shadow.setdefault(register, []).append((field, high, low, reset))
if sum(len(fields) for fields in shadow.values()) != 8:
    failures.append(f"search shadow fields {shadow}")
for register, fields in shadow.items():
    reset_word = 0
    for field, high, low, reset in fields:
        reset_word |= reset << low
        if len(fields) == 1:
            expect(f"KFS_{register}_MASK", field_mask(high, low), f"{register} mask")
            continue
        macro = f"KFS_{register}_{field[len('search_'):].upper()}"
        if high == low:
            expect(macro, 1 << low, f"{field} bit")
        else:
            expect(f"{macro}_SHIFT", low, f"{field} shift")
            expect(f"{macro}_MASK", field_mask(high, low), f"{field} mask")
    if reset_word:
        expect(f"KFS_{register}_DEFAULT", reset_word, f"{register} reset value")

if failures:
    for failure in failures:
        print(f"FAIL check_header: {failure}")
    sys.exit(1)

source = build / "check_header.c"
source.write_text('#include "kfs_regs.h"\n' + "\n".join(checks) + "\nint main(void) { return 0; }\n")
result = subprocess.run(["gcc", "-std=c11", "-Wall", "-Wextra", "-pedantic", "-Werror", f"-I{root / 'sw'}",
                         str(source), "-o", str(build / "check_header")], capture_output=True, text=True)
if result.returncode != 0:
    print(result.stderr)
    print("FAIL check_header")
    sys.exit(1)
print(f"PASS check_header: {address_checks} register addresses, {len(checks) - address_checks} fields and bits")

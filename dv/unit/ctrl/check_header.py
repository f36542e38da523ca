#!/usr/bin/env python3
import pathlib
import re
import subprocess
import sys

root = pathlib.Path(__file__).resolve().parents[3]
build = root / "build" / "ctrl"
build.mkdir(parents=True, exist_ok=True)

rows = []
for line in (root / "doc" / "interface.rst").read_text().splitlines():
    match = re.match(r"^(0x[0-9A-F]{4})\s+([A-Z0-9_]+)\s", line)
    if match and "*" not in line.split()[1]:
        rows.append((int(match.group(1), 16), match.group(2)))

checks = []
for address, name in rows:
    ring = re.match(r"RING([01])_(\w+)", name)
    macro = f"KFS_RING_{ring.group(2)}({ring.group(1)})" if ring else f"KFS_{name}"
    checks.append(f'_Static_assert(({macro}) == 0x{address:04X}u, "{name}");')

if len(checks) < 60:
    print(f"FAIL check_header: only {len(checks)} registers found in the interface note")
    sys.exit(1)

source = build / "check_header.c"
source.write_text('#include "kfs_regs.h"\n' + "\n".join(checks) + "\nint main(void) { return 0; }\n")
result = subprocess.run(["gcc", "-std=c11", "-Wall", "-Wextra", "-pedantic", "-Werror", f"-I{root / 'sw'}",
                         str(source), "-o", str(build / "check_header")], capture_output=True, text=True)
if result.returncode != 0:
    print(result.stderr)
    print("FAIL check_header")
    sys.exit(1)
print(f"PASS check_header: {len(checks)} register addresses")

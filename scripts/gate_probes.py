#!/usr/bin/env python3
"""Name the testbench's observation points in a gate-level netlist.

Synthesis keeps each net that gm_gate_observe reads (dv/gate/gm_gate_bind.sv) but gives it a
generated name. This writes a copy of the netlist in which a wire of the RTL name is assigned
from that net, beside the observer, so the testbench finds it by its RTL path.
"""
import re
import sys

netlist_path, bind_path, out_path = sys.argv[1:4]

binds = {}
for line in open(bind_path):
    match = re.match(r"\s*bind\s+(\w+)\s+gm_gate_observe\s+#\(\.W\(\$bits\((\w+)\)\)\)\s+(\w+)\s*\(", line)
    if match:
        module, signal, instance = match.groups()
        binds[(module, instance)] = signal
if not binds:
    sys.exit("FAIL gate_probes: no observation points in " + bind_path)

text = open(netlist_path).read()
pattern = re.compile(
    r"^([ \t]*)gm_gate_observe\s+#\(\.W\((\d+)'sh([0-9a-fA-F]+)\)\)\s+(\w+)\s*\(\s*\.value\((.*?)\)\s*\);",
    re.M | re.S,
)
module_starts = [(match.start(), match.group(1)) for match in re.finditer(r"^module\s+(\w+)", text, re.M)]


def module_at(position):
    name = None
    for start, module in module_starts:
        if start > position:
            break
        name = module
    return name


found = set()


# a port of a kept module already carries its RTL name, unless synthesis split it into bits
# (escaped names such as \name[3]), which it does when some bits are constant or unused
def module_ports(module):
    header = re.search(r"^module\s+" + re.escape(module) + r"\s*\((.*?)\);", text, re.M | re.S)
    if not header:
        return set()
    return {port.strip() for port in header.group(1).split(",") if re.fullmatch(r"\w+", port.strip())}


def add_probe(match):
    indent, _, width_hex, instance, expression = match.groups()
    module = module_at(match.start())
    key = (module, instance)
    signal = binds.get(key)
    if signal is None:
        return match.group(0)
    found.add(key)
    if signal in module_ports(module):
        return match.group(0)
    width = int(width_hex, 16)
    declaration = f"wire [{width - 1}:0] {signal};" if width > 1 else f"wire {signal};"
    return f"{indent}{declaration}\n{indent}assign {signal} = {expression};\n" + match.group(0)


text = pattern.sub(add_probe, text)
missing = sorted(set(binds) - found)
if missing:
    sys.exit("FAIL gate_probes: observers missing from the netlist: " + ", ".join(f"{m}.{i}" for m, i in missing))
open(out_path, "w").write(text)
print(f"gate_probes: {len(found)} observation points named")

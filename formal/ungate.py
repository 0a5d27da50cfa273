#!/usr/bin/env python3
"""Turn the clock gates of a flattened RTLIL module into flop enables.

usage: ungate.py GATE_CELL IN.il OUT.il

Each instance of GATE_CELL (ports GCLK, ENA, SE, CLK) is removed. Every flop
clocked by its GCLK takes CLK as its clock and ENA | SE as an enable, which is
what a latch-based gate does when the enable is stable while the clock is
high. The proofs then run on one clock, at one step per cycle. Run dffunmap
first, so that no flop has an enable or a synchronous reset yet. The script stops if a gated
clock reaches anything but the clock pin of such a flop.
"""
import re
import sys

gate_type, src, dst = sys.argv[1:]

# Flop types that have a variant with an enable (the same name with "e")
FLOPS = ("$dff", "$adff", "$aldff", "$dffsr")
lines = open(src).read().split("\n")

# Cells as line ranges, in the single module of the design
cells = []
i = 0
while i < len(lines):
    m = re.match(r"^(\s*)cell (\S+) (\S+)$", lines[i])
    if m:
        j = i
        while lines[j].strip() != "end":
            j += 1
        cells.append((i, j, m.group(2), m.group(3)))
        i = j
    i += 1
modules = [l for l in lines if re.match(r"^module ", l)]
if len(modules) != 1:
    sys.exit("ungate: expected one flattened module, found %d" % len(modules))


def ports(first, last):
    out = {}
    for k in range(first, last):
        m = re.match(r"^\s*connect \\(\S+) (.+)$", lines[k])
        if m:
            out[m.group(1)] = m.group(2).strip()
    return out


# Module-level connections between single nets, as alias groups
inside = set()
for first, last, _, _ in cells:
    inside.update(range(first, last + 1))
net_re = r"(\\\S+|\$\S+)(?: \[\d+\])?"
parent = {}


def find(net):
    parent.setdefault(net, net)
    while parent[net] != net:
        net = parent[net]
    return net


aliases = []
for k, l in enumerate(lines):
    m = re.match(r"^\s*connect (%s) (%s)$" % (net_re, net_re), l)
    if m and k not in inside:
        parent[find(m.group(1))] = find(m.group(3))
        aliases.append((k, m.group(1), m.group(3)))

gates = {}
for first, last, kind, name in cells:
    if kind == "\\" + gate_type:
        p = ports(first, last)
        gates[find(p["GCLK"])] = (first, last, p)
if not gates:
    sys.exit("ungate: no %s instance found" % gate_type)

# Every use of a gated clock must be a flop clock pin
for first, last, kind, name in cells:
    for pin, net in ports(first, last).items():
        if find(net) in gates and not (pin == "CLK" and kind in FLOPS):
            if kind == "\\" + gate_type and pin == "GCLK":
                continue
            sys.exit("ungate: gated clock %s reaches %s pin %s of %s" % (net, kind, pin, name))
alias_lines = {k for k, _, _ in aliases}
for k, l in enumerate(lines):
    if k in inside or k in alias_lines or not l.strip().startswith("connect"):
        continue
    for m in re.finditer(net_re, l):
        if m.group(0) in parent and find(m.group(0)) in gates:
            sys.exit("ungate: gated clock used in %s" % l.strip())

edits = {}
drop = set()
wires = []
extra = []
converted = 0
for index, (gclk, (first, last, p)) in enumerate(sorted(gates.items())):
    enable = "\\ungate_enable_%d" % index
    wires.append("  wire %s" % enable)
    extra += [
        "  cell $or $ungate_or_%d" % index,
        "    parameter \\A_SIGNED 0",
        "    parameter \\A_WIDTH 1",
        "    parameter \\B_SIGNED 0",
        "    parameter \\B_WIDTH 1",
        "    parameter \\Y_WIDTH 1",
        "    connect \\A %s" % p["ENA"],
        "    connect \\B %s" % p["SE"],
        "    connect \\Y %s" % enable,
        "  end",
    ]
    drop.update(range(first, last + 1))
    drop.update(k for k, a, b in aliases if find(a) == gclk)
    for cf, cl, kind, name in cells:
        cp = ports(cf, cl)
        if kind in FLOPS and "CLK" in cp and find(cp["CLK"]) == gclk:
            edits[cf] = lines[cf].replace("cell %s " % kind, "cell %se " % kind)
            last_param = max(k for k in range(cf, cl) if lines[k].strip().startswith("parameter"))
            edits[last_param] = lines[last_param] + "\n    parameter \\EN_POLARITY 1'1"
            for k in range(cf, cl):
                if re.match(r"^\s*connect \\CLK ", lines[k]):
                    edits[k] = "    connect \\CLK %s\n    connect \\EN %s" % (p["CLK"], enable)
            converted += 1

module_end = max(k for k, l in enumerate(lines) if l == "end")
out = []
for k, l in enumerate(lines):
    if k in drop:
        continue
    if k == module_end:
        out += extra
    out.append(edits.get(k, l))
    if re.match(r"^module ", l):
        out += wires
open(dst, "w").write("\n".join(out))
print("ungate: %d gate(s), %d flop(s) moved to enables" % (len(gates), converted))

#!/usr/bin/env python3
"""Write the top of a mutant miter from the ports that yosys gives it."""
import json
import re
import sys

ports_json, outputs_json, reset, top = sys.argv[1:5]
env = sys.argv[5] if len(sys.argv) > 5 else ""


def ports(path, module):
    return json.load(open(path))["modules"][module]["ports"]


def name(text):
    return text if text.replace("_", "a").isalnum() and not text[0].isdigit() else "\\" + text + " "


def width(port):
    return len(port["bits"])


miter = ports(ports_json, "miter")
design = set(ports(outputs_json, "gold"))

inputs = [(p, width(v)) for p, v in miter.items() if v["direction"] == "input"]
compares = [p for p, v in miter.items() if v["direction"] == "output" and p.startswith("cmp_")]
outputs = [p for p in compares if p[4:] in design]
states = [p for p in compares if p[4:] not in design]
if not outputs:
    sys.exit("no design output to compare")

# an environment module takes inputs, either copy's outputs and registers, clk and rst_n by name
env_ports = []
if env:
    text = re.sub(r"//.*", "", open(env).read())
    header = text[text.index("(") : text.index(");")]
    env_ports = re.findall(r"input\s+(?:logic\s*)?(?:\[[^]]*\]\s*)*(\\\S+|\w+)", header)
    known = {p for p, _ in inputs} | {p for p, v in miter.items() if v["direction"] == "output"}
    for p in env_ports:
        if p.lstrip("\\") not in known | {"clk", "rst_n"}:
            sys.exit(f"environment port {p} is not a miter port")

lines = [f"module {top} ("]
lines.append(",\n".join(f"  input logic [{w - 1}:0] {name(p)}" for p, w in inputs))
lines.append(");")
lines.append("  logic first = 1'b1;")
lines.append("  always_ff @(posedge in_clk) first <= 1'b0;")
for p in compares:
    lines.append(f"  logic {name(p)};")
watched = [p.lstrip("\\") for p in env_ports if p.lstrip("\\").startswith(("gold_", "gate_"))]
for p in watched:
    lines.append(f"  logic [{width(miter[p]) - 1}:0] {name(p)};")
lines.append("  miter u_miter (")
connections = []
for p, _ in inputs:
    drive = f"in_{reset} & ~first" if p == f"in_{reset}" else name(p)
    connections.append(f"    .{name(p)}({drive})")
for p in compares + watched:
    connections.append(f"    .{name(p)}({name(p)})")
lines.append(",\n".join(connections))
lines.append("  );")
if env:
    lines.append("  fv_env u_env (")
    links = []
    for port in env_ports:
        p = port.lstrip("\\")
        drive = {"clk": "in_clk", "rst_n": f"in_{reset} & ~first"}.get(p, name(p))
        links.append(f"    .{name(p)}({drive})")
    lines.append(",\n".join(links))
    lines.append("  );")

# both copies start from one state, reset is asserted in the first cycle and
# the outputs must agree at every later cycle
lines.append("  always_comb begin")
lines.append("    if (first) begin")
for p in states:
    lines.append(f"      assume (&{name(p)});")
lines.append("    end else begin")
lines.append("      assert (&{" + ", ".join(name(p) for p in outputs) + "});")
lines.append("    end")
lines.append("  end")
lines.append("endmodule")
open(f"{top}.sv", "w").write("\n".join(lines) + "\n")
print(f"{len(outputs)} outputs compared, {len(states)} registers start equal")

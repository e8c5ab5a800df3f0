#!/usr/bin/env python3
# ============================================================================
# prove_equal.py  Open-tool sequential equivalence from reset
# ============================================================================
"""Prove a mutated copy of one unit equal to the original from reset.

Both copies start in one arbitrary state, shared register by register, and
reset is asserted in the first cycle. The proof holds each register pair once
and checks, in every cycle, that both copies compute the same next value for
it and drive the same outputs, so by induction the copies never part. A hinted
register REG=COND is kept in both copies and needs to agree only while COND is
set. Hints are checked like the rest and never assumed, so a wrong hint gives
no answer rather than a pass.

Exit status: 0 equal, 1 an output difference, 2 no answer."""
import argparse
import json
import os
import re
import subprocess
import sys

EQUAL = 0
DIFFERENT = 1
NO_ANSWER = 2

# ---- Per-copy netlist -------------------------------------------------------
# Read ports keep no register of their own, so every register of a memory
# becomes a named word. Undefined constants become zero in both copies alike.
# An interface port at the top becomes one plain port per signal.
COPY_SCRIPT = """
read_slang --allow-toplevel-iface-ports {sources} --top {top}
hierarchy -top {top}
proc
flatten
memory -nomap -nordff
memory_map
opt_clean
async2sync
dffunmap
opt_clean
expose -dff -evert-dff -sep ~
opt_clean
select -assert-none t:$*ff* t:$*latch* t:$mem* t:$sr
setundef -zero
rename {top} {name}
write_rtlil {out}/{name}.il
write_json -compat-int {out}/{name}.json
"""

# ---- Product ----------------------------------------------------------------
PRODUCT_SCRIPT = """
read_rtlil gold.il
read_rtlil gate.il
read_verilog -sv {name}.sv
hierarchy -top {name}
proc
flatten
opt -keepdc
setundef -zero
techmap
opt -fast
dffunmap
aigmap
opt_clean
write_aiger -zinit {name}.aig
"""


def run(command, cwd, log, timeout):
    try:
        with open(log, "w") as handle:
            result = subprocess.run(command, cwd=cwd, stdout=handle,
                                    stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return None
    with open(log) as handle:
        return handle.read() if result.returncode == 0 else None


def ports_of(path, name):
    with open(path) as handle:
        module = json.load(handle)["modules"][name]
    return {port: (info["direction"], len(info["bits"]))
            for port, info in module["ports"].items()}


def escaped(name):
    if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name):
        return name
    return "\\" + name + " "


def split(ports):
    """State ports end in ~q (value) and ~d (next value), clocks in ~c. The
    separator is one that no SystemVerilog name or interface port holds."""
    state = {p[:-2] for p, (d, _) in ports.items() if p.endswith("~q") and d == "input"}
    inputs = {p for p, (d, _) in ports.items() if d == "input" and not p.endswith("~q")}
    outputs = {p for p, (d, _) in ports.items()
               if d == "output" and not p.endswith(("~d", "~c"))}
    return state, inputs, outputs


def write_product(path, name, gold, gate, clock, reset, hints, whole):
    """With whole set, every register stays in both copies and bad is an
    output difference, for the search. Otherwise bad is the proof's check."""
    gold_state, gold_in, gold_out = split(gold)
    gate_state, gate_in, gate_out = split(gate)
    if gold_in != gate_in or gold_out != gate_out:
        raise ValueError("the copies differ in their ports: "
                         + " ".join(sorted((gold_in ^ gate_in) | (gold_out ^ gate_out))))
    for port in gold_in | gold_out:
        if gold[port][1] != gate[port][1]:
            raise ValueError(f"port {port} differs in width")
    if clock not in gold_in or reset not in gold_in:
        raise ValueError(f"no port {clock} or {reset}")
    for register, condition in hints.items():
        for item in (register, condition):
            if item not in gold_state or item not in gate_state:
                raise ValueError(f"hint {register}={condition} names no register of both copies")

    # A register found in one copy only, or with another width, starts from
    # a value of its own.
    paired = sorted(s for s in gold_state & gate_state
                    if gold[s + "~q"][1] == gate[s + "~q"][1])
    lone = {"gold": sorted(gold_state - set(paired)), "gate": sorted(gate_state - set(paired))}
    split_pairs = paired if whole else sorted(hints)
    merged = [s for s in paired if s not in split_pairs]
    data_in = sorted(gold_in - {clock, reset})

    def width(ports, register):
        return ports[register + "~q"][1]

    def vector(bits):
        return f"[{bits - 1}:0]"

    ports = [f"  input {clock}"]
    ports += [f"  input {vector(gold[p][1])} in_{i}" for i, p in enumerate([reset] + data_in)]
    ports += [f"  input {vector(width(gold, s))} first_{i}" for i, s in enumerate(paired)]
    for side, ports_of_side in (("gold", gold), ("gate", gate)):
        ports += [f"  input {vector(width(ports_of_side, s))} lone_{side}_{i}"
                  for i, s in enumerate(lone[side])]
    ports.append("  output bad")
    lines = [f"module {name} (", ",\n".join(ports), ");"]

    # ---- First cycle: shared start and reset ----
    lines.append("  reg started = 1'b0;")
    lines.append(f"  always @(posedge {clock}) started <= 1'b1;")
    lines.append("  wire reset_in = started ? in_0 : 1'b0;")

    def register(tag, bits, first, next_value):
        lines.append(f"  reg {vector(bits)} r_{tag} = {bits}'d0;")
        lines.append(f"  wire {vector(bits)} q_{tag} = started ? r_{tag} : {first};")
        lines.append(f"  always @(posedge {clock}) r_{tag} <= {next_value};")

    value = {}
    for i, s in enumerate(paired):
        lines.append(f"  wire {vector(width(gold, s))} d_gold_{i}, d_gate_{i};")
        if s in merged:
            register(f"m_{i}", width(gold, s), f"first_{i}", f"d_gold_{i}")
            value[("gold", s)] = value[("gate", s)] = f"q_m_{i}"
        else:
            for side in ("gold", "gate"):
                register(f"{side}_{i}", width(gold, s), f"first_{i}", f"d_{side}_{i}")
                value[(side, s)] = f"q_{side}_{i}"
    for side, ports_of_side in (("gold", gold), ("gate", gate)):
        for i, s in enumerate(lone[side]):
            tag = f"lone_{side}_{i}"
            lines.append(f"  wire {vector(width(ports_of_side, s))} d_{tag};")
            register(tag, width(ports_of_side, s), tag, f"d_{tag}")
            value[(side, s)] = f"q_{tag}"

    # ---- Copies ----
    outputs = sorted(gold_out)
    for side, ports_of_side in (("gold", gold), ("gate", gate)):
        connections = [f"    .{escaped(clock)}({clock})", f"    .{escaped(reset)}(reset_in)"]
        connections += [f"    .{escaped(p)}(in_{i + 1})" for i, p in enumerate(data_in)]
        for i, s in enumerate(paired):
            connections.append(f"    .{escaped(s + '~q')}({value[(side, s)]})")
            connections.append(f"    .{escaped(s + '~d')}(d_{side}_{i})")
        for i, s in enumerate(lone[side]):
            connections.append(f"    .{escaped(s + '~q')}({value[(side, s)]})")
            connections.append(f"    .{escaped(s + '~d')}(d_lone_{side}_{i})")
        for i, p in enumerate(outputs):
            lines.append(f"  wire {vector(gold[p][1])} out_{side}_{i};")
            connections.append(f"    .{escaped(p)}(out_{side}_{i})")
        lines.append(f"  {side} u_{side} (")
        lines.append(",\n".join(connections))
        lines.append("  );")

    # ---- Check ----
    terms = [f"(out_gold_{i} != out_gate_{i})" for i in range(len(outputs))]
    if not whole:
        terms += [f"(d_gold_{i} != d_gate_{i})" for i, s in enumerate(paired) if s in merged]
        for s, condition in sorted(hints.items()):
            terms.append(f"(({value[('gold', condition)]} != 0) && "
                         f"({value[('gold', s)]} != {value[('gate', s)]}))")
    lines.append("  assign bad = " + " ||\n    ".join(terms) + ";")
    lines.append("endmodule")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return len(paired), lone


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--gold", required=True, help="tree of the original sources")
    parser.add_argument("--gate", required=True, help="tree of the mutated sources")
    parser.add_argument("--out", required=True)
    parser.add_argument("--clock", default="clk")
    parser.add_argument("--reset", default="rst_n")
    parser.add_argument("--hint", action="append", default=[],
                        help="REG=COND: REG agrees in both copies while COND is set")
    parser.add_argument("--depth", type=int, default=1, help="induction depth")
    parser.add_argument("--frames", type=int, default=20, help="depth of the search")
    parser.add_argument("--timeout", type=int, default=300, help="seconds for each step")
    parser.add_argument("sources", nargs="+", help="source files relative to either tree")
    args = parser.parse_args()

    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)
    hints = dict(h.split("=", 1) for h in args.hint)

    def give_up(reason):
        print(f"prove_equal: {args.top} no answer, {reason}")
        sys.exit(NO_ANSWER)

    # ---- Copies ----
    for name, tree in (("gold", args.gold), ("gate", args.gate)):
        tree = os.path.abspath(tree)
        sources = " ".join(os.path.join(tree, s) for s in args.sources)
        script = COPY_SCRIPT.format(sources=sources, top=args.top, name=name, out=out)
        if run(["yosys", "-q", "-p", script], tree, os.path.join(out, f"{name}.log"),
               args.timeout) is None:
            give_up(f"Yosys failed on the {name} copy")
    gold = ports_of(os.path.join(out, "gold.json"), "gold")
    gate = ports_of(os.path.join(out, "gate.json"), "gate")

    def build(name, whole):
        try:
            paired, lone = write_product(os.path.join(out, f"{name}.sv"), name, gold, gate,
                                         args.clock, args.reset, hints, whole)
        except ValueError as error:
            give_up(str(error))
        if run(["yosys", "-q", "-p", PRODUCT_SCRIPT.format(name=name)], out,
               os.path.join(out, f"{name}.log"), args.timeout) is None:
            give_up(f"Yosys failed on the {name} product")
        return paired, lone

    # ---- Proof ----
    paired, lone = build("check", False)
    print(f"prove_equal: {paired} registers paired, "
          f"{len(lone['gold']) + len(lone['gate'])} in one copy only, {len(hints)} hinted")
    stats = run(["yosys-abc", "-c", "read_aiger check.aig; strash; print_stats"],
                out, os.path.join(out, "stats.log"), args.timeout)
    if stats is not None and re.search(r"lat =\s+0\b", stats):
        # Hashing left no register in the check, so it is a combinational proof.
        log = run(["yosys-abc", "-c", "read_aiger check.aig; strash; iprove -v"],
                  out, os.path.join(out, "induction.log"), args.timeout)
        proved = log is not None and "UNSATISFIABLE" in log
    else:
        log = run(["yosys-abc", "-c", f"read_aiger check.aig; strash; "
                   f"bmc3 -F {args.depth + 1}; ind -F {args.depth + 1} -v"],
                  out, os.path.join(out, "induction.log"), args.timeout)
        base = re.search(r"No output asserted in (\d+) frames", log or "")
        proved = base is not None and int(base.group(1)) >= args.depth + 1 \
            and "Networks are equivalent" in log
    if proved:
        print(f"prove_equal: {args.top} equal")
        sys.exit(EQUAL)

    # ---- Search for an output difference ----
    build("whole", True)
    log = run(["yosys-abc", "-c", f"read_aiger whole.aig; strash; print_stats; "
               f"bmc3 -F {args.frames} -T {args.timeout}"],
              out, os.path.join(out, "search.log"), args.timeout + 60)
    if log is not None and "was asserted in frame" in log:
        print(f"prove_equal: {args.top} different, "
              + re.search(r"asserted in frame \d+", log).group(0))
        sys.exit(DIFFERENT)
    give_up("the induction did not close and the search found no difference")


if __name__ == "__main__":
    main()

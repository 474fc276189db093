#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the shipped RTL"""

import argparse
import glob
import json
import os
import re
import shutil
import subprocess
import sys

import mutants_lib
from mutants_lib import ROOT

BUILD = os.path.join(ROOT, "build", "mutants", "equiv")
INCLUDE = os.path.join(ROOT, "rtl", "include")
RAM = os.path.join(ROOT, "rtl", "common", "lr_spram.v")

# Both sides drop the public names of pure aliases (opt_clean -purge) before eqy
# matches nets. Otherwise opt_clean can keep a different name of an alias pair on
# each side, and eqy then cuts a partition at different nets in gold and gate and
# reports a difference where the logic is the same.
CONFIG = """[options]
splitnets on

[gold]
read_verilog -I {include} {ram_mode} {blackboxes}
read_verilog -I {include} {read_mode} {others} {gold}
{chparam}
prep -top {top}
opt_clean -purge
{ram_map}
async2sync

[gate]
read_verilog -I {include} {ram_mode} {blackboxes}
read_verilog -I {include} {read_mode} {others} {gate}
{chparam}
prep -top {top}
opt_clean -purge
{ram_map}
async2sync

{match}
{strategy}
"""

# Prove every partition by k-induction with sby, the only eqy strategy. The eqy
# sat strategy is not used because it passes check C1, a changed next state.
STRATEGY = """[strategy induction]
use sby
depth 5
engine smtbmc yices
"""

# Each copy is elaborated, flattened, mapped to gates and renamed on its own, so
# that both can read the same submodule files. Undefined bits, among them an
# out-of-range part select, become free values of their own copy before any
# optimization, which could otherwise pick the value that hides a difference.
COPY = """read_verilog -nosynthesis -I {include} {files}
{chparam}
prep -top {top}
setundef -anyseq
flatten
memory_map
techmap
setundef -anyseq
opt -fast -keepdc
rename {top} {name}
design -stash {name}
"""

MITER = """[options]
mode prove

[engines]
abc pdr

[script]
{gold_copy}
{gate_copy}
design -copy-from equiv_gold -as equiv_gold equiv_gold
design -copy-from equiv_gate -as equiv_gate equiv_gate
read_verilog -formal {wrapper}
prep -top equiv_miter
chformal -lower
select -assert-count {asserts} t:$assert
"""


def module_name(text):
    match = re.search(r"^\s*module\s+(\w+)", text, re.MULTILINE)
    return match.group(1) if match else None


def chparam_line(options, top):
    if not options.param:
        return ""
    settings = " ".join(f"-set {name} {value}" for name, value in (item.split("=", 1) for item in options.param))
    return f"chparam {settings} {top}"


def run_logged(command, work, name):
    result = subprocess.run(command, cwd=work, capture_output=True, text=True, stdin=subprocess.DEVNULL)
    log = os.path.join(work, name)
    with open(log, "w", encoding="utf-8") as handle:
        handle.write(result.stdout + result.stderr)
    return result, log


def prove_eqy(options, row, top, source, gate, work):
    """Prove with eqy, every partition by k-induction."""
    others = [os.path.join(ROOT, path) for path in options.read]

    # leave the net that the mutant assigns unmatched, so only its effect is compared
    match = re.match(r"\s*(?:assign\s+)?(\w+)(?:\[[^\]]*\])?\s*<?=[^=]", row["old"])
    unmatched = ""
    if match and options.unmatch:
        net = match.group(1)
        # splitnets names every bit of a vector net, which eqy finds with the pattern net[]
        unmatched = f"[match {top}]\n"
        for side in ("gold", "gate"):
            unmatched += f"{side}-nomatch {net}\n{side}-nomatch {net}[]\n"
    config = os.path.join(work, "equiv.eqy")
    with open(config, "w", encoding="utf-8") as handle:
        handle.write(
            CONFIG.format(
                include=INCLUDE,
                blackboxes=RAM,
                others=" ".join(others),
                chparam=chparam_line(options, top),
                match=unmatched,
                ram_mode="-nosynthesis" if options.ram else "-lib",
                ram_map="memory_map\nopt -fast" if options.ram else "",
                read_mode="-nosynthesis" if options.ram else "",
                strategy=STRATEGY,
                gold=source,
                gate=gate,
                top=top,
            )
        )

    print(f"equiv: {options.id} on {top} by eqy, k-induction per partition, {options.jobs} at a time")
    run = os.path.join(work, "run")
    result, log = run_logged(["eqy", "-f", "-j", str(options.jobs), "-d", run, config], work, "eqy.log")

    # count the partitions that the induction strategy proved, every one must be
    partitions = {os.path.basename(path)[:-3] for path in glob.glob(os.path.join(run, "partitions", "*.il"))}
    proved = set(re.findall(r"Proved equivalence of partition '([^']+)' using strategy 'induction'", result.stdout))
    missing = sorted(partitions - proved)
    if (
        result.returncode == 0
        and "Successfully proved designs equivalent" in result.stdout
        and partitions
        and not missing
    ):
        print(f"equiv: {options.id} proved equivalent, {len(proved)}/{len(partitions)} partitions, log in {log}")
        return 0
    print(
        f"ERROR: {options.id} not proved equivalent (eqy exit {result.returncode}, "
        f"{len(proved & partitions)}/{len(partitions)} partitions proved), log in {log}"
    )
    if missing:
        print(f"unproved partitions: {', '.join(missing[:10])}")
    print("\n".join(result.stdout.splitlines()[-15:]))
    return 1


def ports_of(options, top, files, work):
    """Read the ports of the module at the chosen parameters from a Yosys JSON netlist."""
    netlist = os.path.join(work, "ports.json")
    script = f"read_verilog -nosynthesis -I {INCLUDE} {' '.join(files)}; {chparam_line(options, top)}; prep -top {top}; write_json {netlist}"
    result, log = run_logged(["yosys", "-q", "-p", script], work, "ports.log")
    if result.returncode != 0 or not os.path.exists(netlist):
        return None, log
    with open(netlist, encoding="utf-8") as handle:
        module = json.load(handle)["modules"][top]
    return [(name, port["direction"], len(port["bits"])) for name, port in module["ports"].items()], log


def write_wrapper(path, ports):
    """Write the miter: both copies share every input, rst_n is low in the first cycle, every output is compared."""
    inputs = [(name, width) for name, direction, width in ports if direction == "input"]
    outputs = [(name, width) for name, direction, width in ports if direction == "output"]
    text = ["// Reset miter of a mutant", "module equiv_miter ("]
    text.append(",\n".join(f"    {name}" for name, _ in inputs))
    text.append(");")
    text.append("")
    for name, width in inputs:
        text.append(f"  input wire [{width - 1}:0] {name};")
    text.append("")
    for name, width in outputs:
        text.append(f"  wire [{width - 1}:0] gold_{name};")
        text.append(f"  wire [{width - 1}:0] gate_{name};")
    text.append("")
    for copy in ("gold", "gate"):
        connections = [f"      .{name}({name})" for name, _ in inputs]
        connections += [f"      .{name}({copy}_{name})" for name, _ in outputs]
        text.append(f"  equiv_{copy} u_{copy} (")
        text.append(",\n".join(connections))
        text.append("  );")
        text.append("")
    text.append("  // hold both copies in reset in the first cycle")
    text.append("  reg equiv_first_q = 1'b1;")
    text.append("")
    text.append("  always @(posedge clk) begin")
    text.append("    equiv_first_q <= 1'b0;")
    text.append("  end")
    text.append("")
    text.append("  // compare every output in every cycle")
    text.append("  always @(*) begin")
    text.append("    if (equiv_first_q) begin")
    text.append("      assume (!rst_n);")
    text.append("    end")
    for name, _ in outputs:
        text.append(f"    assert (gold_{name} == gate_{name});")
    text.append("  end")
    text.append("")
    text.append("endmodule")
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(text) + "\n")
    return len(outputs)


def prove_reset(options, top, source, gate, work):
    """Prove with a miter of both copies reset together, unbounded with abc pdr."""
    others = [os.path.join(ROOT, path) for path in options.read]
    gold_files = [RAM] + others + [source]
    gate_files = [RAM] + others + [gate]
    ports, log = ports_of(options, top, gold_files, work)
    if ports is None:
        print(f"ERROR: {options.id} could not read the ports of {top}, log in {log}")
        return 1
    names = {name for name, _, _ in ports}
    if not {"clk", "rst_n"} <= names or any(direction == "inout" for _, direction, _ in ports):
        print(f"ERROR: {options.id} needs a module with clk and rst_n and no inout port")
        return 1
    wrapper = os.path.join(work, "equiv_miter.v")
    asserts = write_wrapper(wrapper, ports)
    if asserts == 0:
        print(f"ERROR: {options.id} {top} has no output to compare")
        return 1

    chparam = chparam_line(options, top)
    config = os.path.join(work, "miter.sby")
    with open(config, "w", encoding="utf-8") as handle:
        handle.write(
            MITER.format(
                gold_copy=COPY.format(include=INCLUDE, files=" ".join(gold_files), chparam=chparam, top=top, name="equiv_gold"),
                gate_copy=COPY.format(include=INCLUDE, files=" ".join(gate_files), chparam=chparam, top=top, name="equiv_gate"),
                wrapper=wrapper,
                asserts=asserts,
            )
        )

    print(f"equiv: {options.id} on {top} by a reset miter, {asserts} outputs, abc pdr")
    run = os.path.join(work, "miter")
    result, log = run_logged(["sby", "-f", "-d", run, config], work, "sby.log")
    words = []
    status_file = os.path.join(run, "status")
    if os.path.exists(status_file):
        with open(status_file, encoding="utf-8") as handle:
            words = handle.read().split()
    status = words[0] if words else "none"
    if result.returncode == 0 and status == "PASS" and "DONE (PASS" in result.stdout:
        print(f"equiv: {options.id} proved equivalent from reset, log in {log}")
        return 0
    print(f"ERROR: {options.id} not proved equivalent from reset (sby exit {result.returncode}, status {status}), log in {log}")
    print("\n".join(result.stdout.splitlines()[-10:]))
    return 1


def parse(argv):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id", help="mutant id, for example M028")
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE of the module, to prove at a reduced size")
    parser.add_argument("--unmatch", action="store_true", help="leave the net that the mutant assigns unmatched (eqy only)")
    parser.add_argument("--ram", action="store_true", help="read the RAM wrapper's model instead of a black box (eqy only)")
    parser.add_argument("--read", action="append", default=[], help="an RTL file of a submodule of the module")
    parser.add_argument("--reset", action="store_true", help="prove from reset with a miter and abc pdr instead of eqy")
    parser.add_argument("--jobs", type=int, default=1, help="eqy partitions proved at a time")
    return parser.parse_args(argv)


def prove(row, options):
    """Return 0 when the row's mutant is proved equivalent to its shipped file."""
    if options.reset and (options.unmatch or options.ram):
        print("ERROR: --unmatch and --ram apply to the eqy proof only, the reset miter always reads the RAM model")
        return 1

    # apply the mutant to a copy of its file
    source = os.path.join(ROOT, row["file"])
    with open(source, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    mutated = mutants_lib.mutate_lines(lines, row)
    if mutated is None:
        print(f"ERROR: {row['file']} line {row['line']} no longer reads the old text")
        return 1
    work = os.path.join(BUILD, options.id)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    gate = os.path.join(work, os.path.basename(source))
    with open(gate, "w", encoding="utf-8") as handle:
        handle.write("\n".join(mutated))

    top = module_name("\n".join(lines))
    if top is None:
        print(f"ERROR: no module in {row['file']}")
        return 1
    print(f"equiv: {options.id} {row['file']} line {row['line']}")
    if options.reset:
        return prove_reset(options, top, source, gate, work)
    return prove_eqy(options, row, top, source, gate, work)


def main():
    options = parse(sys.argv[1:])
    rows = {row["id"]: row for row in mutants_lib.read_table()}
    if options.id not in rows:
        print(f"ERROR: {options.id} is not in the mutant table")
        return 1
    return prove(rows[options.id], options)


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the shipped RTL with eqy"""

import argparse
import os
import re
import shutil
import subprocess
import sys

import mutants_lib
from mutants_lib import ROOT

BUILD = os.path.join(ROOT, "build", "mutants", "equiv")

CONFIG = """[options]
splitnets on

[gold]
read_verilog -I {include} {ram_mode} {blackboxes}
read_verilog -I {include} {read_mode} {others} {gold}
{chparam}
prep -top {top}
{ram_map}
async2sync

[gate]
read_verilog -I {include} {ram_mode} {blackboxes}
read_verilog -I {include} {read_mode} {others} {gate}
{chparam}
prep -top {top}
{ram_map}
async2sync

{match}
{strategy}
"""

SAT = """[strategy simple]
use sat
depth 10
"""

SBY = """[strategy induction]
use sby
depth 5
engine smtbmc yices
"""


def module_name(text):
    match = re.search(r"^\s*module\s+(\w+)", text, re.MULTILINE)
    return match.group(1) if match else None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id", help="mutant id, for example M028")
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE of the module, to prove at a reduced size")
    parser.add_argument("--unmatch", action="store_true", help="leave the net that the mutant assigns unmatched")
    parser.add_argument("--sby", action="store_true", help="prove the partitions by induction with sby instead of sat")
    parser.add_argument("--ram", action="store_true", help="read the RAM wrapper's model instead of a black box")
    parser.add_argument("--read", action="append", default=[], help="an RTL file of a submodule of the module")
    options = parser.parse_args()

    rows = {row["id"]: row for row in mutants_lib.read_table()}
    if options.id not in rows:
        print(f"ERROR: {options.id} is not in the mutant table")
        return 1
    row = rows[options.id]

    # apply the mutant to a copy of its file
    source = os.path.join(ROOT, row["file"])
    with open(source, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    number = row["line"]
    mutated = mutants_lib.mutate_lines(lines, row)
    if mutated is None:
        print(f"ERROR: {row['file']} line {number} no longer reads the old text")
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

    # black-box the RAM wrapper unless asked for its model, and read the named submodule files
    blackbox = os.path.join(ROOT, "rtl", "common", "lr_spram.v")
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
    chparam = ""
    if options.param:
        settings = " ".join(f"-set {name} {value}" for name, value in (item.split("=", 1) for item in options.param))
        chparam = f"chparam {settings} {top}"
    config = os.path.join(work, "equiv.eqy")
    with open(config, "w", encoding="utf-8") as handle:
        handle.write(
            CONFIG.format(
                include=os.path.join(ROOT, "rtl", "include"),
                blackboxes=blackbox,
                others=" ".join(others),
                chparam=chparam,
                match=unmatched,
                ram_mode="-nosynthesis" if options.ram else "-lib",
                ram_map="memory_map\nopt -fast" if options.ram else "",
                read_mode="-nosynthesis" if options.ram else "",
                strategy=SBY if options.sby else SAT,
                gold=source,
                gate=gate,
                top=top,
            )
        )

    # run the proof
    print(f"equiv: {options.id} on {top} ({row['file']} line {number})")
    result = subprocess.run(
        ["eqy", "-f", "-d", os.path.join(work, "run"), config],
        cwd=work,
        capture_output=True,
        text=True,
        stdin=subprocess.DEVNULL,
    )
    log = os.path.join(work, "eqy.log")
    with open(log, "w", encoding="utf-8") as handle:
        handle.write(result.stdout + result.stderr)
    if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
        print(f"equiv: {options.id} proved equivalent, log in {log}")
        return 0
    print(f"ERROR: {options.id} not proved equivalent (eqy exit {result.returncode}), log in {log}")
    print("\n".join(result.stdout.splitlines()[-15:]))
    return 1


if __name__ == "__main__":
    sys.exit(main())

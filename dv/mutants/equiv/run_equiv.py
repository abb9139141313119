#!/usr/bin/env python3
"""Sequential equivalence of surviving mutants against the unmutated unit.

Usage: run_equiv.py [--ids M02,M29]

For each row of the table below, the mutant line of mutants.tsv is applied
to a copy of its file under build/muteq/run/<id>/, the copy's module is renamed,
and Yosys builds a miter of the two units with read_slang. A wrapper drives
the shared reset low in the first cycle and asserts that every output
matches from the second cycle on. Two SymbiYosys tasks then run: a bounded
search for a trace that tells the two apart, and an unbounded proof (abc pdr
on the outputs, or k-induction on the pairing of every flop where PAIRING
gives one). A mutant is proved equivalent only when the proof passes.
Anything else (a trace, an error, a time-out or an undecided proof) is
reported as it is and fails.
"""
import argparse
import concurrent.futures
import csv
import json
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
WORK = ROOT / "build" / "muteq" / "run"
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
MUTANT_SUFFIX = "_mutant"
BMC_DEPTH = 12
TIME_LIMIT = 300  # seconds for each SymbiYosys task

# UNITS UNDER CHECK
# id: (module, parameter overrides, expected verdict)
# "equivalent" rows must pass the proof, "different" rows must give a trace.
CASES = {
    "M00": ("jsd_eng_res", [], "equivalent"),  # unmutated copy, checks the miter itself
    "M02": ("jsd_disp_adm", [], "different"),
    "M10": ("jsd_rob_scale", ["ENGINES=2"], "different"),
    "M12": ("jsd_eng", [], "equivalent"),
    "M21": ("jsd_disp", [], "different"),  # o_trc_disp_sc while o_trc_disp_valid is low
    "M27": ("jsd_llr", [], "different"),  # equal only while a context keeps its nt and perm
    "M29": ("jsd_eng_res", [], "equivalent"),
}

# PAIRING INVARIANTS
# For an equivalence candidate the proof task also asserts that every flop
# of the mutant equals its namesake in the design. A register listed here
# may differ while its guard flop of the design is low. These are the
# reasons found by reading the RTL, and the proof checks them.
PAIRING = {
    "M00": {},
    "M29": {"beat_r": "full_r"},
}

SOURCE_LIST = ROOT / "rtl" / "jsd_mm.f"
MACRO_LIST = ROOT / "rtl" / "macros" / "jsd_macros_sim.f"


def read_rows():
    with TABLE.open() as handle:
        return {row["id"]: row for row in csv.DictReader(handle, delimiter="\t")}


def file_list(path):
    files = []
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("+", "-", "//", "#")):
            files.append(str(ROOT / line))
    return files


def make_mutant(row, module, dest):
    """Copy the row's file, apply its line and rename the module."""
    source = ROOT / row["file"]
    lines = source.read_text().split("\n")
    if row["id"] != "M00":
        number = int(row["line"])
        if lines[number - 1].strip() != row["old"]:
            found = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
            if len(found) != 1:
                raise RuntimeError(f"{row['id']}: line gone")
            number = found[0]
        text = lines[number - 1]
        lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    body = "\n".join(lines)
    body, count = re.subn(rf"^module\s+{module}\b", f"module {module}{MUTANT_SUFFIX}", body,
                          count=1, flags=re.M)
    if count != 1:
        raise RuntimeError(f"{row['id']}: module {module} not found in {row['file']}")
    target = dest / (module + MUTANT_SUFFIX + ".sv")
    target.write_text(body)
    return target


def yosys(script, log):
    result = subprocess.run(["yosys", "-q", "-l", str(log), "-p", script],
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"yosys failed, see {log}:\n{result.stderr[-2000:]}")


def build_miter(identity, module, params, row, dest):
    mutant = make_mutant(row, module, dest)
    sources = file_list(MACRO_LIST) + file_list(SOURCE_LIST) + [str(mutant)]
    overrides = " ".join(f"-G {p}" for p in params)
    # Out-of-range selects give x. Both copies take them as zero, so x is
    # resolved the same way in each and cannot make a false difference.
    script = "; ".join([
        f"read_slang --ignore-assertions --ignore-timing -D JSD_MM {overrides} --top {module} "
        f"--top {module}{MUTANT_SUFFIX} " + " ".join(sources),
        "setattr -mod -unset top",
        "proc",
        "flatten",
        "memory -nomap",
        "memory_map",
        "techmap t:$shiftx",
        "opt -fast",
        "setundef -zero",
        f"miter -equiv -flatten -make_outputs {module} {module}{MUTANT_SUFFIX} miter",
        "hierarchy -top miter",
        "opt_clean",
        f"write_rtlil {dest / 'miter.il'}",
        f"write_json {dest / 'miter.json'}",
    ])
    yosys(script, dest / "miter.log")

    design = json.loads((dest / "miter.json").read_text())["modules"]["miter"]
    tie_state(dest, design)
    ports = design["ports"]
    inputs = [(name, len(p["bits"])) for name, p in ports.items() if p["direction"] == "input"]
    names = {name for name, _ in inputs}
    if "in_i_clk" not in names or "in_i_rst_n" not in names:
        raise RuntimeError(f"{identity}: miter has no in_i_clk or in_i_rst_n")
    write_wrapper(dest, inputs)


def tie_state(dest, design):
    """Start both copies from one arbitrary state.

    Flops without reset power up at any value, and the two copies must see
    the same value or even an unmutated copy differs from its original.
    Every flop output wire of the original is assumed equal to its namesake
    in the mutant in the initial state only. Reset then acts from there.
    """
    flop_bits = set()
    for cell in design["cells"].values():
        if "dff" in cell["type"] or "dlatch" in cell["type"]:
            flop_bits.update(b for b in cell["connections"].get("Q", []) if isinstance(b, int))
    names = design["netnames"]
    pairs = []
    covered = set()
    for name, net in sorted(names.items()):
        if not name.startswith("gold.") or net.get("hide_name"):
            continue
        twin = names.get("gate." + name[len("gold."):])
        if twin is None or len(twin["bits"]) != len(net["bits"]):
            continue
        if all(b in flop_bits for b in net["bits"]):
            pairs.append((name, len(net["bits"])))
            covered.update(net["bits"])
    gold_bits = {b for k, n in names.items() if k.startswith("gold.") for b in n["bits"]}
    gold_flops = flop_bits & gold_bits
    loose = len(gold_flops - covered)

    cells = ["  wire $tie_init", "  cell $initstate $tie_initstate", "    connect \\Y $tie_init",
             "  end"]
    for index, (name, width) in enumerate(pairs):
        gate = "gate." + name[len("gold."):]
        cells += [
            f"  wire $tie_eq_{index}",
            f"  cell $eq $tie_cmp_{index}",
            "    parameter \\A_SIGNED 0", "    parameter \\B_SIGNED 0",
            f"    parameter \\A_WIDTH {width}", f"    parameter \\B_WIDTH {width}",
            "    parameter \\Y_WIDTH 1",
            f"    connect \\A \\{name}", f"    connect \\B \\{gate}",
            f"    connect \\Y $tie_eq_{index}",
            "  end",
            f"  cell $assume $tie_assume_{index}",
            f"    connect \\A $tie_eq_{index}", "    connect \\EN $tie_init",
            "  end",
        ]
    text = (dest / "miter.il").read_text()
    (dest / "miter.il").write_text(insert_cells(text, cells))
    (dest / "tie.txt").write_text(f"{len(pairs)} flop wires tied, {loose} flop bits not tied\n")

    exceptions = PAIRING.get(dest.name)
    if exceptions is None:
        return
    checks = []
    for index, (name, width) in enumerate(pairs):
        base = name[len("gold."):]
        enable = "1'1"
        if base in exceptions:
            checks += [f"  wire $pair_guard_{index}",
                       f"  cell $logic_not $pair_not_{index}",
                       "    parameter \\A_SIGNED 0", "    parameter \\A_WIDTH 1",
                       "    parameter \\Y_WIDTH 1",
                       f"    connect \\A \\gold.{exceptions[base]}",
                       f"    connect \\Y $pair_guard_{index}", "  end"]
            enable = f"$pair_guard_{index}"
            checks += [f"  wire $pair_on_{index}",
                       f"  cell $logic_not $pair_inv_{index}",
                       "    parameter \\A_SIGNED 0", "    parameter \\A_WIDTH 1",
                       "    parameter \\Y_WIDTH 1", f"    connect \\A {enable}",
                       f"    connect \\Y $pair_on_{index}", "  end"]
            enable = f"$pair_on_{index}"
        checks += [f"  cell $assert $pair_assert_{index}",
                   f"    connect \\A $tie_eq_{index}", f"    connect \\EN {enable}", "  end"]
    (dest / "miter_pairs.il").write_text(insert_cells((dest / "miter.il").read_text(), checks))


def insert_cells(text, cells):
    start = text.index("module \\miter")
    end = text.index("\nend", start)
    return text[:end] + "\n" + "\n".join(cells) + text[end:]


def write_wrapper(dest, inputs):
    free = [(name, width) for name, width in inputs if name not in ("in_i_clk", "in_i_rst_n")]
    lines = ["module jsd_miter_top (", "    input logic i_clk,", "    input logic i_rst_n,"]
    for name, width in free:
        lines.append(f"    input logic [{width - 1}:0] {name},")
    lines[-1] = lines[-1].rstrip(",")
    lines += [
        ");",
        "",
        "  logic first_r = 1'b1;",
        "  logic trigger;",
        "",
        "  always_ff @(posedge i_clk) first_r <= 1'b0;",
        "",
        "  miter u_miter (",
        "      .in_i_clk  (i_clk),",
        "      .in_i_rst_n(i_rst_n && !first_r),",
    ]
    for name, _ in free:
        lines.append(f"      .{name}({name}),")
    lines += [
        "      .trigger(trigger)",
        "  );",
        "",
        "  // ASSERTIONS",
        "  always_comb begin",
        "    if (!first_r) assert (!trigger);",
        "  end",
        "",
        "endmodule",
        "",
    ]
    (dest / "jsd_miter_top.sv").write_text("\n".join(lines))


def write_sby(dest):
    pairs = (dest / "miter_pairs.il").exists()
    text = f"""[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth {BMC_DEPTH}
prove: mode prove
{"prove: depth 4" if pairs else ""}
timeout {TIME_LIMIT}

[engines]
bmc: abc bmc3
prove: {"smtbmc yices" if pairs else "abc pdr"}

[script]
bmc: read_rtlil miter.il
prove: read_rtlil {"miter_pairs.il" if pairs else "miter.il"}
read -formal jsd_miter_top.sv
prep -top jsd_miter_top

[files]
miter.il
jsd_miter_top.sv
{"miter_pairs.il" if pairs else ""}
"""
    (dest / "miter.sby").write_text(text)


def run_task(dest, task):
    result = subprocess.run(["sby", "-f", "miter.sby", task], cwd=dest,
                            capture_output=True, text=True)
    status = (dest / f"miter_{task}" / "status")
    word = status.read_text().split()[0] if status.exists() else "ERROR"
    return word, result.stdout


def check(identity, rows):
    module, params, expect = CASES[identity]
    row = rows["M29" if identity == "M00" else identity].copy()
    row["id"] = identity
    dest = WORK / identity
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    try:
        build_miter(identity, module, params, row, dest)
    except RuntimeError as error:
        return "error", str(error), expect
    write_sby(dest)
    with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pool:
        bmc, prove = pool.map(lambda task: run_task(dest, task)[0], ("bmc", "prove"))
    if prove == "PASS":
        method = "k-induction on the pairing" if (dest / "miter_pairs.il").exists() else "abc pdr"
        return "equivalent", f"{method}, full proof (bmc {bmc})", expect
    if bmc == "FAIL" or (prove == "FAIL" and not (dest / "miter_pairs.il").exists()):
        task = "bmc" if bmc == "FAIL" else "prove"
        trace = dest / f"miter_{task}" / "engine_0" / "trace.vcd"
        return "different", f"trace {trace.relative_to(ROOT)}", expect
    return "undecided", f"bmc {bmc} at depth {BMC_DEPTH}, proof {prove}", expect


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--ids", help="comma-separated ids, default all")
    args = parser.parse_args()
    for tool in ("yosys", "sby"):
        if shutil.which(tool) is None:
            print(f"{tool} is not installed, so no mutant can be checked")
            return 1
    rows = read_rows()
    chosen = args.ids.split(",") if args.ids else list(CASES)
    unknown = [i for i in chosen if i not in CASES]
    if unknown:
        print(f"unknown ids: {', '.join(unknown)}")
        return 1

    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(chosen)) as pool:
        outcomes = list(pool.map(lambda identity: check(identity, rows), chosen))
    for identity, (verdict, detail, expect) in zip(chosen, outcomes):
        ok = verdict == expect
        passed += ok
        failed += not ok
        print(f"{identity} {CASES[identity][0]:14} {verdict:11} expected {expect:11} ({detail})",
              flush=True)
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

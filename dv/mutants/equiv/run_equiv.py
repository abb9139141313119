#!/usr/bin/env python3
"""Sequential equivalence of surviving mutants against the unmutated unit.

Usage: run_equiv.py [--ids M02,M12] [--tree DIR] [--jobs N]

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

Rows of STRUCTURAL are proved with the Yosys equivalence passes instead:
both units are read with the macros as black boxes, equiv_make pairs every
signal of one name, equiv_struct merges the identical logic, and
equiv_simple must prove every pair that is left, first within one cycle and
then with the cycle before. A row of GUARDS leaves a register unpaired that
may differ while its guard is low, and SymbiYosys then proves the pairs
left over together with the guarded registers by k-induction. --tree takes
the RTL from another checkout, for a unit whose lines are being rewritten
elsewhere.
"""
import argparse
import concurrent.futures
import csv
import json
import re
import shutil
import subprocess
import sys
import time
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
    "M00": ("jsd_disp_adm", [], "equivalent"),  # unmutated copy, checks the miter itself
    "M02": ("jsd_disp_adm", [], "different"),
    "M10-scale": ("jsd_rob_scale", ["ENGINES=2"], "different"),  # at its own ports, not at jsd_rob's
    "M21": ("jsd_disp", [], "different"),  # o_trc_disp_sc while o_trc_disp_valid is low
}
# Row of mutants.tsv whose file the unmutated M00 copies
CASE_ROWS = {"M00": "M02", "M10-scale": "M10"}

# PAIRING INVARIANTS
# For an equivalence candidate the proof task also asserts that every flop
# of the mutant equals its namesake in the design. A register listed here
# may differ while its guard flop of the design is low. These are the
# reasons found by reading the RTL, and the proof checks them.
PAIRING = {
    "M00": {},
}

# STRUCTURAL PROOFS
# id: (row of mutants.tsv, unit, signals left unpaired, pairs that must stay
# unproved). An unpaired register may hold another value in the mutant, and
# the proof must then show that no paired signal sees it. The last two rows
# check the flow itself: M25 is a real difference, and M07 with ready_r paired
# leaves that pair unproved, because its reset value differs.
READY_WIRES = ["u_stage.ready_r", "u_stage.o_hbeat_ready", "hbeat_ready"]
KILL_WIRES = ["killed_r", "s1_killed", "u_out.i_killed", "u_out.cap_killed_r",
              "u_out.u_res.i_cap_killed", "u_out.u_res.killed_r", "u_out.u_res.last_beat_r"]
BEAT_WIRES = ["beat_r", "beat", "lanes", "out_r", "o_res"]
# Registers left unpaired that must equal their namesake while their guard,
# a signal paired in both units, is high (always, for a guard of None). The
# pairs that equiv_simple leaves, and these registers, are then proved
# together by k-induction (see guard_proof). A register that reads a guarded
# one is left unpaired and asserted too, because equiv_struct would
# otherwise pair the guarded register backwards through it.
GUARDS = {
    "M12": {"killed_r": "running_r", "u_out.cap_killed_r": "u_out.cap_valid_r",
            "u_out.u_res.killed_r": None, "u_out.u_res.last_beat_r": None},
    "M29": {"beat_r": "full_r", "out_r": None},
    "M29-unguarded": {"beat_r": None, "out_r": None},
}
GUARD_DEPTH = 2
GUARD_TIME_LIMIT = 1800
STRUCTURAL = {
    # ready_r differs only in reset, and jsd_hbuf gates every use of it with run_r
    "M07": ("M07", "jsd_hbuf", READY_WIRES, []),
    # head_new_group differs for an end marker, and its only reader ands it with head_live
    "M08": ("M08", "jsd_qhy", ["head_new_group"], []),
    "M18": ("M18", "jsd_csr", [], []),
    # killed_r differs only in the cycle after reset, when every context is free
    "M12": ("M12", "jsd_eng", KILL_WIRES, []),
    # beat_r differs only while full_r is low, and out_r loads the beat only while it is high
    "M29": ("M29", "jsd_eng_res", BEAT_WIRES, []),
    # flow check: without its guard beat_r differs after reset, so the induction must fail
    "M29-unguarded": ("M29", "jsd_eng_res", BEAT_WIRES, ["guard"]),
    "M25": ("M25", "jsd_csr", [], ["perf_clear"]),
    "M07-paired": ("M07", "jsd_hbuf", [], ["u_stage.ready_r"]),
}
# Submodules that a row reads as black boxes in both units. The mutated line
# lies outside them, and equiv_make pairs the input pins of each pair of
# instances as it does for the macros, so each pair sees the same inputs.
STRUCT_BLACKBOXES = {"M12": ["jsd_pen", "jsd_llr", "jsd_eng_calc", "jsd_eng_slice", "jsd_ram_2p"]}
STRUCT_SEQ = 1  # cycles before the current one in an equiv_simple cone
# Word-level logic is merged only forwards, once its inputs are paired.
# Merged backwards, the inputs of a commutative cell can be paired the wrong
# way round, and those false pairs then fail the run.
FORWARD_ONLY = ("$not $pos $neg $and $or $xor $xnor $reduce_and $reduce_or $reduce_xor "
                "$reduce_xnor $reduce_bool $shl $shr $sshl $sshr $shift $shiftx $lt $le $eq $ne "
                "$eqx $nex $ge $gt $add $sub $mul $div $mod $divfloor $modfloor $pow $logic_not "
                "$logic_and $logic_or $mux $pmux $bmux $demux $bwmux $bweqx").split()
STRUCT_TIME_LIMIT = 1800  # seconds for the whole Yosys run

# PROOFS UNDER AN INVARIANT
# id: (row of mutants.tsv, unit, miter module in this folder, formal job whose
# harness and invariants the miter reuses). The miter runs the design inside
# that harness, takes the harness's proved assertions as assumptions, and
# asserts every register of the mutant equal to its namesake in the design,
# except the registers of MASKED, which the miter compares under a mask.
INVARIANT = {
    # the extra index slot of a hard row is at its Nt, which the release never emits
    "M10": ("M10", "jsd_rob", "jsd_rob_m10_miter", "rob:rows_induction"),
    # flow check: with the masks one field off, the base case must fail
    "M10-shifted": ("M10", "jsd_rob", "jsd_rob_m10_miter", "rob:rows_induction"),
}
INVARIANT_PARAMS = {"M10-shifted": ["FIELD_SHIFT=1"]}
INVARIANT_EXPECT = {"M10-shifted": "different"}
MASKED = {
    "M10": ["u_scale.s4_hard_row_r", "u_scale.s5_hard_row_r", "u_scale.s6_hard_row_r",
            "u_scale.row_data_r"] + [f"u_out.slot_rows_r[{k}]" for k in range(4)],
}
# Signals of both units that the miter reads, driven after flattening
ROB_RAM_PINS = ["prep_valid", "prep_tag", "prep_scale", "prep_out", "scale_meta_rd_en",
                "scale_meta_rd_tag", "out_meta_rd_en", "out_meta_rd_tag", "wr_valid", "wr_addr",
                "rd_en", "rd_addr"]
MITER_NETS = {
    "M10": [("gold_s3_meta", "u_gold.u_rob.u_scale.s3_meta_r"),
            ("gold_s6_hard", "u_gold.u_rob.u_scale.s6_hard_r"),
            ("gold_s4_row", "u_gold.u_rob.u_scale.s4_hard_row_r"),
            ("gold_s5_row", "u_gold.u_rob.u_scale.s5_hard_row_r"),
            ("gold_s6_row", "u_gold.u_rob.u_scale.s6_hard_row_r"),
            ("gold_row_data", "u_gold.u_rob.u_scale.row_data_r"),
            ("gold_rd_data", "u_gold.u_rob.rd_data"),
            ("mut_s4_row", "u_mut.u_scale.s4_hard_row_r"),
            ("mut_s5_row", "u_mut.u_scale.s5_hard_row_r"),
            ("mut_s6_row", "u_mut.u_scale.s6_hard_row_r"),
            ("mut_row_data", "u_mut.u_scale.row_data_r"),
            ("u_mut.rd_data", "mut_rd_data"),
            ("u_mut.scale_meta", "u_gold.u_rob.scale_meta"),
            ("u_mut.out_meta", "u_gold.u_rob.out_meta"),
            ("gold_alloc_ready", "u_gold.u_rob.o_alloc_ready"),
            ("gold_alloc_tag", "u_gold.u_rob.o_alloc_tag"),
            ("gold_res_ready", "u_gold.u_rob.o_res_ready"),
            ("gold_chunk_valid", "u_gold.u_rob.o_chunk_valid"),
            ("gold_chunk", "u_gold.u_rob.o_chunk"),
            ("gold_rel_valid", "u_gold.u_rob.o_rel_valid"),
            ("gold_rel_tag", "u_gold.u_rob.o_rel_tag"),
            ("gold_rel_job", "u_gold.u_rob.o_rel_job"),
            ("gold_rel_sc", "u_gold.u_rob.o_rel_sc")]
    + [(f"{side}_slot_rows_{k}", f"{unit}.u_out.slot_rows_r[{k}]")
       for k in range(4) for side, unit in (("gold", "u_gold.u_rob"), ("mut", "u_mut"))]
    + [(f"{side}_{pin}", f"{unit}.{pin}") for pin in ROB_RAM_PINS
       for side, unit in (("gold", "u_gold.u_rob"), ("mut", "u_mut"))],
}
INVARIANT_DEPTH = 3
INVARIANT_TIME_LIMIT = 1800

SOURCE_ROOT = ROOT  # RTL tree, changed by --tree


def read_rows():
    with TABLE.open() as handle:
        return {row["id"]: row for row in csv.DictReader(handle, delimiter="\t")}


def file_list(path):
    files = []
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("+", "-", "//", "#")):
            files.append(str(SOURCE_ROOT / line))
    return files


def source_lists():
    return (SOURCE_ROOT / "rtl" / "macros" / "jsd_macros_sim.f", SOURCE_ROOT / "rtl" / "jsd_mm.f")


def make_mutant(row, module, dest):
    """Copy the row's file, apply its line and rename the module.

    When the line lies in a submodule of the unit, the submodule is renamed,
    and a copy of the unit that instantiates the renamed submodule is written
    as well. Returns the files of the mutant.
    """
    source = SOURCE_ROOT / row["file"]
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
    inner = re.search(r"^module\s+(\w+)", body, flags=re.M)
    if inner is None:
        raise RuntimeError(f"{row['id']}: no module in {row['file']}")
    inner = inner.group(1)
    body = re.sub(rf"^module\s+{inner}\b", f"module {inner}{MUTANT_SUFFIX}", body, count=1,
                  flags=re.M)
    files = []
    if inner != module:
        files.append(dest / (inner + MUTANT_SUFFIX + ".sv"))
        files[-1].write_text(body)
        unit = [Path(f) for f in file_list(source_lists()[1]) if Path(f).stem == module]
        if len(unit) != 1:
            raise RuntimeError(f"{row['id']}: no file of {module} in the file list")
        body, count = re.subn(rf"^module\s+{module}\b", f"module {module}{MUTANT_SUFFIX}",
                              unit[0].read_text(), count=1, flags=re.M)
        body, instances = re.subn(rf"^(\s*){inner}(\s)", rf"\g<1>{inner}{MUTANT_SUFFIX}\g<2>",
                                  body, flags=re.M)
        if count != 1 or instances != 1:
            raise RuntimeError(f"{row['id']}: {module} must hold exactly one {inner}")
    files.append(dest / (module + MUTANT_SUFFIX + ".sv"))
    files[-1].write_text(body)
    return files


def yosys(script, log):
    result = subprocess.run(["yosys", "-q", "-l", str(log), "-p", script],
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"yosys failed, see {log}:\n{result.stderr[-2000:]}")


def build_miter(identity, module, params, row, dest):
    mutant = make_mutant(row, module, dest)
    macro_list, source_list = source_lists()
    sources = file_list(macro_list) + file_list(source_list) + [str(f) for f in mutant]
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
    row = rows[CASE_ROWS.get(identity, identity)].copy()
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


def keep_apart(guards):
    """Selection of every cell but the drivers of the guarded registers.

    equiv_struct would otherwise merge the two copies of a guarded register
    backwards from a merged reader and pair its next values, which differ.
    """
    names = [f"w:{register}_{side}" for register in guards for side in ("gold", "gate")]
    return "* " + " ".join(names) + " %u" * (len(names) - 1) + " %ci1 %d"


def structural_script(module, unpaired, mutant, dest):
    guarded = dest.name in GUARDS
    macro_list, source_list = source_lists()
    sources = file_list(macro_list) + file_list(source_list) + [str(f) for f in mutant]
    macros = sorted({Path(f).stem for f in file_list(macro_list)
                     if Path(f).stem.startswith(("fakeram", "fakeregfile"))})
    macros += STRUCT_BLACKBOXES.get(dest.name, [])
    (dest / "unpaired.txt").write_text("".join(name + "\n" for name in unpaired))
    blacklist = f"-blacklist {dest / 'unpaired.txt'} " if unpaired else ""
    # The macros stay black boxes. equiv_make merges the two copies of each
    # macro and pairs its input pins, so its contents are never compared bit
    # by bit.
    return "\n".join([
        "read_slang --ignore-assertions --ignore-timing -D JSD_MM "
        + " ".join(f"--blackboxed-module {m}" for m in macros)
        + f" --top {module} --top {module}{MUTANT_SUFFIX} " + " ".join(sources),
        "setattr -mod -unset top",
        "proc",
        "flatten",
        "opt_clean",
        "memory -nomap",
        "memory_map",
        "opt -fast",
        f"equiv_make {blacklist}{module} {module}{MUTANT_SUFFIX} equiv",
        "hierarchy -top equiv",
        "equiv_struct -icells " + " ".join(f"-fwonly {cell}" for cell in FORWARD_ONLY)
        + (" " + keep_apart(GUARDS[dest.name]) if guarded else ""),
        "equiv_status",
        "equiv_simple -seq 0",
        "equiv_status",
        f"equiv_simple -seq {STRUCT_SEQ}",
        *(["equiv_status", "equiv_remove", f"write_rtlil {dest / 'left.il'}"]
          if guarded else ["equiv_status -assert"]),
        "",
    ])


def guard_proof(identity, dest, guards):
    """Prove the pairs left by equiv_simple, and each guarded register, by k-induction.

    Every $equiv cell still unproved becomes an assertion that its two
    inputs are equal, and its output is taken from the design, as the
    pairing does for the proved cells. A guarded register of the mutant must
    equal the design's while its guard is high. Both units start in one
    state: each pair left and each guarded register is assumed equal in the
    initial state only. Returns the sby status word and the number of pairs
    asserted.
    """
    text = (dest / "left.il").read_text()
    cell = re.compile(r"^  cell \$equiv (\S+)\n    connect \\A (.+)\n    connect \\B (.+)\n"
                      r"    connect \\Y (.+)\n  end\n", flags=re.M)
    pairs = [(a, b, y) for _, a, b, y in cell.findall(text)]
    text = cell.sub("", text)
    checks = ["  wire $guard_init", "  cell $initstate $guard_initstate",
              "    connect \\Y $guard_init", "  end"]

    def compare(index, a, b, width, guard=None):
        lines = [f"  wire $guard_eq_{index}", f"  cell $eq $guard_cmp_{index}",
                 "    parameter \\A_SIGNED 0", "    parameter \\B_SIGNED 0",
                 f"    parameter \\A_WIDTH {width}", f"    parameter \\B_WIDTH {width}",
                 "    parameter \\Y_WIDTH 1", f"    connect \\A {a}", f"    connect \\B {b}",
                 f"    connect \\Y $guard_eq_{index}", "  end",
                 f"  cell $assume $guard_start_{index}", f"    connect \\A $guard_eq_{index}",
                 "    connect \\EN $guard_init", "  end"]
        if guard is None:
            lines += [f"  cell $assert $guard_check_{index}", f"    connect \\A $guard_eq_{index}",
                      "    connect \\EN 1'1", "  end"]
        else:
            lines += [f"  cell $assert $guard_check_{index}", f"    connect \\A $guard_eq_{index}",
                      f"    connect \\EN {guard}", "  end"]
        return lines

    for index, (a, b, y) in enumerate(pairs):
        checks += compare(index, a, b, 1)
        checks.append(f"  connect {y} {a}")
    declared = {name: int(width or 1) for width, name in
                re.findall(r"^  wire (?:width (\d+) )?(?:\S+ \d+ )*(\S+)$", text, flags=re.M)}
    for offset, (register, guard) in enumerate(guards.items()):
        gold, gate = f"\\{register}_gold", f"\\{register}_gate"
        if gold not in declared or gate not in declared:
            raise RuntimeError(f"{identity}: {register} is not left unpaired in both units")
        checks += compare(len(pairs) + offset, gold, gate, declared[gold],
                          None if guard is None else f"\\{guard}")
    (dest / "guard.il").write_text(insert_cells(text.replace("module \\equiv", "module \\miter"),
                                                checks))
    (dest / "guard.sby").write_text(f"""[options]
mode prove
depth {GUARD_DEPTH}
timeout {GUARD_TIME_LIMIT}

[engines]
smtbmc bitwuzla

[script]
read_rtlil guard.il
hierarchy -top miter
cutpoint -blackbox

[files]
guard.il
""")
    subprocess.run(["sby", "-f", "guard.sby"], cwd=dest, capture_output=True, text=True)
    status = dest / "guard" / "status"
    return (status.read_text().split()[0] if status.exists() else "ERROR"), len(pairs)


def check_structural(identity, rows):
    """Equivalence by the Yosys equivalence passes, for rows of STRUCTURAL."""
    row_id, module, unpaired, stay = STRUCTURAL[identity]
    expect = "unproved " + ",".join(stay) if stay else "equivalent"
    dest = WORK / identity
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    try:
        mutant = make_mutant(rows[row_id], module, dest)
    except RuntimeError as error:
        return "error", str(error), expect
    (dest / "equiv.ys").write_text(structural_script(module, unpaired, mutant, dest))
    log = dest / "equiv.log"
    start = time.monotonic()
    try:
        result = subprocess.run(["yosys", "-q", "-l", str(log), "-s", str(dest / "equiv.ys")],
                                capture_output=True, text=True, timeout=STRUCT_TIME_LIMIT)
    except subprocess.TimeoutExpired:
        return "undecided", f"stopped at the {STRUCT_TIME_LIMIT} s limit", expect
    seconds = round(time.monotonic() - start)
    text = log.read_text() if log.exists() else ""
    status = re.findall(r"Of those cells (\d+) are proven and (\d+) are unproven", text)
    where = log.relative_to(ROOT)
    if not status:
        return "error", f"no equiv_status result, see {where}", expect
    proved, left = (int(n) for n in status[-1])
    final = text[text.rfind("Executing EQUIV_STATUS"):]
    if identity in GUARDS:
        if result.returncode != 0 or not (dest / "left.il").exists():
            return "error", f"the pairing stopped, see {where}", expect
        try:
            verdict, asserted = guard_proof(identity, dest, GUARDS[identity])
        except RuntimeError as error:
            return "error", str(error), expect
        seconds = round(time.monotonic() - start)
        guarded = ", ".join(r + (f" while {g}" if g else "") for r, g in GUARDS[identity].items())
        if verdict == "PASS":
            return ("equivalent", f"{proved} pairs proved by equiv_simple, {asserted} pairs and "
                    f"{guarded} by k-induction to depth {GUARD_DEPTH}, {seconds} s", expect)
        return ("undecided" if verdict in ("UNKNOWN", "TIMEOUT", "ERROR") else "unproved guard",
                f"k-induction {verdict} on {asserted} pairs and {guarded}, {seconds} s, "
                f"see {(dest / 'guard').relative_to(ROOT)}", expect)
    if result.returncode == 0 and left == 0 and "Equivalence successfully proven!" in final:
        merged = int(status[0][0])
        one_cycle = int(status[1][0]) - merged
        return ("equivalent", f"{proved} pairs: {merged} merged, {one_cycle} proved within one "
                f"cycle, {proved - merged - one_cycle} with the cycle before, {seconds} s", expect)
    names = sorted({name for name in re.findall(r"Unproven \$equiv \S+ \\(\S+)_gold", final)})
    return ("unproved " + ",".join(names),
            f"{left} of {proved + left} pairs unproved, {seconds} s, see {where}", expect)


def formal_job(job):
    """Files and harness lines of a job of dv/formal, from its sby file."""
    name, task = job.split(":")
    sby = ROOT / "dv" / "formal" / f"jsd_{name}.sby"
    text = sby.read_text()
    files = [line.strip() for line in text[text.index("[files]") + 7:].splitlines() if line.strip()]
    prefix = f"{task}: "
    script = [line[len(prefix):] for line in text.splitlines() if line.startswith(prefix)]
    return sby.parent, files, script


def check_invariant(identity, rows):
    """Equivalence in the harness of a proved invariant, for rows of INVARIANT.

    Both units are read with their RAMs as black boxes. The design sits in the
    harness of the formal job, and that harness's assertions, proved by the
    job, become assumptions. Every register of the mutant is asserted equal
    to its namesake and assumed equal in the initial state; the registers of
    MASKED are compared by the miter's own assertions instead. SymbiYosys
    proves all of them by k-induction.
    """
    row_id, module, miter, job = INVARIANT[identity]
    expect = INVARIANT_EXPECT.get(identity, "equivalent")
    dest = WORK / identity
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    try:
        mutant = make_mutant(rows[row_id], module, dest)
    except RuntimeError as error:
        return "error", str(error), expect
    folder, files, script = formal_job(job)
    sources = [str((folder / f).resolve()) for f in files]
    rtl = [f for f in sources if "/rtl/" in f]
    if SOURCE_ROOT != ROOT:
        rtl = [str(SOURCE_ROOT / Path(f).relative_to(ROOT)) for f in rtl]
    harness = [f for f in sources if "/rtl/" not in f and not f.endswith("_check.sv")]
    reads = [line for line in script if line.startswith("read_slang")]
    connects = [line.split() for line in script if line.startswith("connect -set")]
    if len(reads) != 2 or not connects:
        return "error", f"no harness found in the job {job}", expect
    harness_defines = [w for i, w in enumerate(reads[1].split()) if w == "-D"
                       or (i > 0 and reads[1].split()[i - 1] == "-D")]
    lines = [
        "read_slang --ignore-assertions --ignore-timing --no-synthesis-define "
        "--blackboxed-module jsd_ram_2p " + " ".join(rtl + [str(f) for f in mutant])
        + f" --top {module} --top {module}{MUTANT_SUFFIX} -G ENGINES=2",
        "read_slang " + " ".join(harness_defines) + " "
        + " ".join([f for f in rtl if f.endswith("_pkg.sv")] + harness
                   + [str(Path(__file__).parent / f"{miter}.sv")]) + f" --top {miter}"
        + "".join(f" -G {p}" for p in INVARIANT_PARAMS.get(identity, [])),
        f"hierarchy -top {miter}",
        "proc",
        "flatten",
        # The harness's assertions were proved by its own job.
        f"chformal -assert2assume {miter}/u_gold.*",
        "memory_map",
    ]
    lines += [f"connect -set u_gold.{a} u_gold.{b}" for _, _, a, b in connects]
    lines += [f"connect -set {a} {b}" for a, b in MITER_NETS[row_id]]
    # The RAM outputs are cut only now, so that the mutant's read data is
    # taken from the design's and not from a free value of its own.
    lines += ["cutpoint -blackbox", f"prep -top {miter}", "opt -full", "techmap t:$shiftx", "opt -fast",
              "setundef -anyseq", f"write_rtlil {dest / 'model.il'}",
              f"write_json {dest / 'model.json'}", ""]
    (dest / "model.ys").write_text("\n".join(lines))
    start = time.monotonic()
    result = subprocess.run(["yosys", "-q", "-l", str(dest / "model.log"), "-s",
                             str(dest / "model.ys")], capture_output=True, text=True)
    if result.returncode != 0:
        return "error", f"the miter did not build, see {(dest / 'model.log').relative_to(ROOT)}", expect
    design = json.loads((dest / "model.json").read_text())["modules"][miter]
    try:
        asserted = pair_registers(dest, design, MASKED[row_id], miter)
    except RuntimeError as error:
        return "error", f"{identity}: {error}", expect
    (dest / "miter.sby").write_text(f"""[options]
mode prove
depth {INVARIANT_DEPTH}
timeout {INVARIANT_TIME_LIMIT}

[engines]
smtbmc bitwuzla

[script]
read_rtlil pairs.il
prep -top {miter}

[files]
pairs.il
""")
    subprocess.run(["sby", "-f", "miter.sby"], cwd=dest, capture_output=True, text=True)
    status = dest / "miter" / "status"
    verdict = status.read_text().split()[0] if status.exists() else "ERROR"
    seconds = round(time.monotonic() - start)
    where = (dest / "miter").relative_to(ROOT)
    if verdict == "PASS":
        return ("equivalent", f"{asserted} registers paired and the masked rows, by k-induction "
                f"to depth {INVARIANT_DEPTH} under {job}, {seconds} s", expect)
    return ("undecided" if verdict in ("UNKNOWN", "TIMEOUT", "ERROR") else "different",
            f"k-induction {verdict}, {seconds} s, see {where}", expect)


def pair_registers(dest, design, masked, top):
    """Assert each register of the mutant equal to the design's, and tie their start.

    Returns the number of registers asserted. The registers of masked are only
    tied at the start.
    """
    flop_bits = set()
    for cell in design["cells"].values():
        if "dff" in cell["type"] or "dlatch" in cell["type"]:
            flop_bits.update(b for b in cell["connections"].get("Q", []) if isinstance(b, int))
    names = design["netnames"]
    gold, gate = "u_gold.u_rob.", "u_mut."
    cells = ["  wire $pair_init", "  cell $initstate $pair_initstate", "    connect \\Y $pair_init",
             "  end"]
    # Other names of a masked register (a port that carries it) are masked too.
    masked_bits = set()
    for register in masked:
        for side in (gold, gate):
            if side + register in names:
                masked_bits.update(b for b in names[side + register]["bits"] if isinstance(b, int))
    asserted = 0
    index = 0
    for name, net in sorted(names.items()):
        if not name.startswith(gold) or net.get("hide_name"):
            continue
        base = name[len(gold):]
        twin = names.get(gate + base)
        if twin is None or len(twin["bits"]) != len(net["bits"]):
            continue
        # The optimizer may have made a bit of a register constant in one
        # unit only, and it leaves bits that nothing reads undriven. A bit is
        # compared when it is a flop or a constant in each unit, and a flop
        # in at least one.
        def plain(bit):
            return bit in flop_bits or isinstance(bit, str)

        kept = [i for i, (a, b) in enumerate(zip(net["bits"], twin["bits"]))
                if plain(a) and plain(b) and (a in flop_bits or b in flop_bits)]
        if base not in masked:
            kept = [i for i in kept
                    if net["bits"][i] not in masked_bits and twin["bits"][i] not in masked_bits]
        if not kept:
            continue
        width = len(kept)
        side_a = "{ " + " ".join(f"\\{name} [{i}]" for i in reversed(kept)) + " }"
        side_b = "{ " + " ".join(f"\\{gate + base} [{i}]" for i in reversed(kept)) + " }"
        cells += [f"  wire $pair_eq_{index}", f"  cell $eq $pair_cmp_{index}",
                  "    parameter \\A_SIGNED 0", "    parameter \\B_SIGNED 0",
                  f"    parameter \\A_WIDTH {width}", f"    parameter \\B_WIDTH {width}",
                  "    parameter \\Y_WIDTH 1", f"    connect \\A {side_a}",
                  f"    connect \\B {side_b}", f"    connect \\Y $pair_eq_{index}", "  end",
                  f"  cell $assume $pair_start_{index}", f"    connect \\A $pair_eq_{index}",
                  "    connect \\EN $pair_init", "  end"]
        if base not in masked:
            cells += [f"  cell $assert $pair_check_{index}", f"    connect \\A $pair_eq_{index}",
                      "    connect \\EN 1'1", "  end"]
            asserted += 1
        index += 1
    text = (dest / "model.il").read_text()
    start = text.index(f"module \\{top}")
    end = text.index("\nend", start)
    (dest / "pairs.il").write_text(text[:end] + "\n" + "\n".join(cells) + text[end:])
    missing = [m for m in masked if gold + m not in names or gate + m not in names]
    if missing:
        raise RuntimeError(f"masked registers not found: {', '.join(missing)}")
    return asserted


def main():
    global SOURCE_ROOT
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--ids", help="comma-separated ids, default all")
    parser.add_argument("--tree", help="take the RTL from this checkout instead of this one")
    parser.add_argument("--jobs", type=int, default=0, help="ids checked at once, default all")
    args = parser.parse_args()
    if args.tree:
        SOURCE_ROOT = Path(args.tree).resolve()
    for tool in ("yosys", "sby"):
        if shutil.which(tool) is None:
            print(f"{tool} is not installed, so no mutant can be checked")
            return 1
    rows = read_rows()
    chosen = args.ids.split(",") if args.ids else list(CASES) + list(STRUCTURAL) + list(INVARIANT)
    unknown = [i for i in chosen if i not in CASES and i not in STRUCTURAL and i not in INVARIANT]
    if unknown:
        print(f"unknown ids: {', '.join(unknown)}")
        return 1

    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs or len(chosen)) as pool:
        outcomes = list(pool.map(
            lambda identity: (check_structural if identity in STRUCTURAL
                              else check_invariant if identity in INVARIANT else check)(identity, rows),
            chosen))
    for identity, (verdict, detail, expect) in zip(chosen, outcomes):
        ok = verdict == expect
        passed += ok
        failed += not ok
        unit = (STRUCTURAL[identity][1] if identity in STRUCTURAL
                else INVARIANT[identity][1] if identity in INVARIANT else CASES[identity][0])
        print(f"{identity} {unit:14} {verdict:11} expected {expect:11} ({detail})", flush=True)
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

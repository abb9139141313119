#!/usr/bin/env python3
"""Prove surviving mutants of mutants.tsv equivalent to the design, or show them different.

Each row applies its mutant line to a copy of one file under muteq/run/<id>/
of the build folder and renames the copy's module. A row passes when its
verdict is the one it expects. A trace, an error, a time-out or an undecided
proof where a proof is expected fails. --tree takes the RTL from another checkout.
"""
import argparse
import concurrent.futures
import json
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from run import ROOT, TABLE, mutate_text, read_tsv  # noqa: E402

WORK = ROOT / "build" / "muteq" / "run"  # under --build-dir
SUFFIX = "_mutant"
SOURCE_ROOT = ROOT  # RTL tree, changed by --tree

# MITERS ON THE OUTPUTS
# id: (module, parameter overrides, expected verdict, row of mutants.tsv)
CASES = {
    "M00": ("jsd_disp_adm", [], "equivalent", None),  # unmutated copy, checks the miter itself
    "M10-scale": ("jsd_rob_scale", ["ENGINES=2"], "different", "M10"),  # at its own ports
    "M21": ("jsd_disp", [], "different", "M21"),  # o_trc_disp_sc while o_trc_disp_valid is low
}
PAIRED = {"M00"}  # the proof asserts every flop equal to its namesake, by k-induction
BMC_DEPTH = 12
# The engines of abc stop after TIME_LIMIT seconds of their own, and the model
# build before them is not counted, since it took the whole limit on a loaded
# machine. RUN_LIMIT stops a whole run, model and trace included. The k-induction
# of a PAIRED row has no limit of its own, so its run stops after TIME_LIMIT.
TIME_LIMIT = 300
RUN_LIMIT = 1800

# STRUCTURAL PROOFS
# id: (row of mutants.tsv, unit, signals left unpaired, pairs that must stay
# unproved). The last three rows check the flow itself.
READY_WIRES = ["u_stage.ready_r", "u_stage.o_hbeat_ready", "hbeat_ready"]
KILL_WIRES = ["killed_r", "s1_killed", "u_out.i_killed", "u_out.cap_killed_r",
              "u_out.u_res.i_cap_killed", "u_out.u_res.killed_r", "u_out.u_res.last_beat_r"]
BEAT_WIRES = ["beat_r", "beat", "lanes", "out_r", "o_res"]
STRUCTURAL = {
    "M07": ("M07", "jsd_hbuf", READY_WIRES, []),
    "M08": ("M08", "jsd_qhy", ["head_new_group"], []),
    "M18": ("M18", "jsd_csr", [], []),
    "M12": ("M12", "jsd_eng", KILL_WIRES, []),
    "M29": ("M29", "jsd_eng_res", BEAT_WIRES, []),
    "M29-unguarded": ("M29", "jsd_eng_res", BEAT_WIRES, ["guard"]),
    "M25": ("M25", "jsd_csr", [], ["perf_clear"]),
    "M07-paired": ("M07", "jsd_hbuf", [], ["u_stage.ready_r"]),
}
# Unpaired registers that must equal their namesake while their guard, a
# signal paired in both units, is high (always, for None). A register that
# reads a guarded one is listed too, because equiv_struct would otherwise pair
# the guarded register backwards through it.
GUARDS = {
    "M12": {"killed_r": "running_r", "u_out.cap_killed_r": "u_out.cap_valid_r",
            "u_out.u_res.killed_r": None, "u_out.u_res.last_beat_r": None},
    "M29": {"beat_r": "full_r", "out_r": None},
    "M29-unguarded": {"beat_r": None, "out_r": None},
}
GUARD_DEPTH = 2
STRUCT_BLACKBOXES = {"M12": ["jsd_pen", "jsd_llr", "jsd_eng_calc", "jsd_eng_slice", "jsd_ram_2p"]}
STRUCT_SEQ = 1  # cycles before the current one in an equiv_simple cone
# Word-level cells merged only forwards, because a backward merge can pair
# the inputs of a commutative cell the wrong way round.
FORWARD_ONLY = ("$not $pos $neg $and $or $xor $xnor $reduce_and $reduce_or $reduce_xor "
                "$reduce_xnor $reduce_bool $shl $shr $sshl $sshr $shift $shiftx $lt $le $eq $ne "
                "$eqx $nex $ge $gt $add $sub $mul $div $mod $divfloor $modfloor $pow $logic_not "
                "$logic_and $logic_or $mux $pmux $bmux $demux $bwmux $bweqx").split()
LONG_LIMIT = 1800  # seconds for a structural run, a guard proof or an invariant proof

# PROOFS UNDER AN INVARIANT
# id: (row of mutants.tsv, unit, miter module in this folder, formal job
# whose harness and proved assertions it reuses, miter parameters, verdict)
INVARIANT = {
    "M10": ("M10", "jsd_rob", "jsd_rob_m10_miter", "rob:rows_induction", [], "equivalent"),
    # flow check: with the masks one field off, the base case must fail
    "M10-shifted": ("M10", "jsd_rob", "jsd_rob_m10_miter", "rob:rows_induction",
                    ["FIELD_SHIFT=1"], "different"),
}
INVARIANT_DEPTH = 3
MASKED = ["u_scale.s4_hard_row_r", "u_scale.s5_hard_row_r", "u_scale.s6_hard_row_r",
          "u_scale.row_data_r"] + [f"u_out.slot_rows_r[{k}]" for k in range(4)]
# Signals of both units that the miter reads, joined after flattening
GOLD, MUT = "u_gold.u_rob", "u_mut"
ROB_RAM_PINS = ["prep_valid", "prep_tag", "prep_scale", "prep_out", "scale_meta_rd_en",
                "scale_meta_rd_tag", "out_meta_rd_en", "out_meta_rd_tag", "wr_valid", "wr_addr",
                "rd_en", "rd_addr"]
MITER_NETS = (
    [(f"gold_{name}", f"{GOLD}.u_scale.{register}") for name, register in
     [("s3_meta", "s3_meta_r"), ("s6_hard", "s6_hard_r"), ("s4_row", "s4_hard_row_r"),
      ("s5_row", "s5_hard_row_r"), ("s6_row", "s6_hard_row_r"), ("row_data", "row_data_r")]]
    + [("gold_rd_data", f"{GOLD}.rd_data")]
    + [(f"mut_{name}", f"{MUT}.u_scale.{register}") for name, register in
       [("s4_row", "s4_hard_row_r"), ("s5_row", "s5_hard_row_r"), ("s6_row", "s6_hard_row_r"),
        ("row_data", "row_data_r")]]
    + [(f"{MUT}.rd_data", "mut_rd_data"), (f"{MUT}.scale_meta", f"{GOLD}.scale_meta"),
       (f"{MUT}.out_meta", f"{GOLD}.out_meta")]
    + [(f"gold_{pin}", f"{GOLD}.o_{pin}") for pin in
       ["alloc_ready", "alloc_tag", "res_ready", "chunk_valid", "chunk", "rel_valid", "rel_tag",
        "rel_job", "rel_sc"]]
    + [(f"{side}_slot_rows_{k}", f"{unit}.u_out.slot_rows_r[{k}]")
       for k in range(4) for side, unit in (("gold", GOLD), ("mut", MUT))]
    + [(f"{side}_{pin}", f"{unit}.{pin}") for pin in ROB_RAM_PINS
       for side, unit in (("gold", GOLD), ("mut", MUT))])


# SOURCES AND MUTANTS

def file_list(name):
    return [str(SOURCE_ROOT / line.strip()) for line in (SOURCE_ROOT / "rtl" / name).read_text().splitlines()
            if line.strip() and not line.strip().startswith(("+", "-", "//", "#"))]


def sources(mutant):
    return file_list("macros/jsd_macros_sim.f") + file_list("jsd_mm.f") + [str(f) for f in mutant]


def shown(path):
    return os.path.relpath(path, ROOT)


def table_row(rows, identity):
    if identity not in rows:
        raise RuntimeError(f"{identity} is no longer in the mutant table")
    return rows[identity]


def fresh(identity):
    shutil.rmtree(WORK / identity, ignore_errors=True)
    (WORK / identity).mkdir(parents=True)
    return WORK / identity


def undecided(verdict, otherwise):
    return "undecided" if verdict in ("UNKNOWN", "TIMEOUT", "ERROR") else otherwise


def make_mutant(row, module, dest, mutated=True):
    """Write the mutated file with its module renamed, and the unit that holds it.

    Where the line lies in a submodule of the unit, a copy of the unit that
    instantiates the renamed submodule is written too.
    """
    body = (SOURCE_ROOT / row["file"]).read_text()
    if mutated:
        body = mutate_text(body, row)
        if body is None:
            raise RuntimeError(f"{row['id']}: line gone")
    inner = re.search(r"^module\s+(\w+)", body, flags=re.M)
    if inner is None:
        raise RuntimeError(f"{row['id']}: no module in {row['file']}")
    inner = inner.group(1)
    body = re.sub(rf"^module\s+{inner}\b", f"module {inner}{SUFFIX}", body, count=1, flags=re.M)
    files = []
    if inner != module:
        files.append(dest / f"{inner}{SUFFIX}.sv")
        files[-1].write_text(body)
        unit = [Path(f) for f in file_list("jsd_mm.f") if Path(f).stem == module]
        if len(unit) != 1:
            raise RuntimeError(f"{row['id']}: no file of {module} in the file list")
        body, count = re.subn(rf"^module\s+{module}\b", f"module {module}{SUFFIX}",
                              unit[0].read_text(), count=1, flags=re.M)
        body, instances = re.subn(rf"^(\s*){inner}(\s)", rf"\g<1>{inner}{SUFFIX}\g<2>", body,
                                  flags=re.M)
        if count != 1 or instances != 1:
            raise RuntimeError(f"{row['id']}: {module} must hold exactly one {inner}")
    files.append(dest / f"{module}{SUFFIX}.sv")
    files[-1].write_text(body)
    return files


# TOOLS AND RTLIL CELLS

def yosys(dest, name, script, limit=None):
    (dest / f"{name}.ys").write_text(script)
    return subprocess.run(["yosys", "-q", "-l", str(dest / f"{name}.log"), "-s", str(dest / f"{name}.ys")],
                          capture_output=True, text=True, timeout=limit)


def sby(dest, name, text=None, tasks=()):
    """Status word of a SymbiYosys run, or a list of one per task, ERROR where it left none.

    The tasks run side by side in one call. Two calls on one file share its
    status database, and in one run the second call ended right after
    copying its files, where it opens that database, and left no status.
    """
    if text:
        (dest / f"{name}.sby").write_text(text)
    with open(dest / f"{name}.out", "w") as output:
        subprocess.run(["sby", "-f", f"{name}.sby", *tasks], cwd=dest, stdout=output,
                       stderr=subprocess.STDOUT)
    words = []
    for task in tasks or [None]:
        status = dest / (f"{name}_{task}" if task else name) / "status"
        words.append(status.read_text().split()[0] if status.exists() else "ERROR")
    return words if tasks else words[0]


def bmc_status(folder, verdict):
    """The verdict of an abc bmc3 run, with PASS kept only where every frame was checked.

    bmc3 stopped by its time limit prints the frames it finished, and
    SymbiYosys takes that for a pass.
    """
    if verdict != "PASS":
        return verdict
    log = folder / "engine_0" / "logfile.txt"
    text = log.read_text(errors="replace") if log.exists() else ""
    frames = re.findall(r"No output asserted in (\d+) frames\. Resource limit reached \((\w+)", text)
    if frames and int(frames[-1][0]) >= BMC_DEPTH and frames[-1][1] != "timeout":
        return "PASS"
    if "reachable states are visited" in text:
        return "PASS"
    return "TIMEOUT"


def clock(line):
    hours, minutes, seconds = (int(n) for n in line.split()[1].split(":"))
    return hours * 3600 + minutes * 60 + seconds


def sby_times(folder):
    """Seconds of the model build and of the engine in a SymbiYosys run, from its log."""
    log = folder / "logfile.txt"
    lines = log.read_text(errors="replace").splitlines() if log.exists() else []
    lines = [line for line in lines if re.match(r"SBY \d+:\d+:\d+ ", line)]
    start = [clock(line) for line in lines if re.search(r" engine_0(\.\w+)?: starting process", line)]
    # The first end of each engine process, before any trace is written
    ends = {}
    for line in lines:
        found = re.search(r" (engine_0(\.\w+)?): finished", line)
        if found:
            ends.setdefault(found.group(1), clock(line))
    if not lines or not start:
        return "no engine ran"
    model = (start[0] - clock(lines[0])) % 86400
    if not ends:
        return f"model {model} s, engine stopped"
    return f"model {model} s, engine {(max(ends.values()) - start[0]) % 86400} s"


def sby_text(**sections):
    return "\n".join(f"[{name}]\n" + "\n".join(lines) + "\n" for name, lines in sections.items())


def prove_sby(il, depth, script):
    return sby_text(options=["mode prove", f"depth {depth}", f"timeout {LONG_LIMIT}"],
                    engines=["smtbmc bitwuzla"], script=[f"read_rtlil {il}", script], files=[il])


def cell(kind, name, ports, params=()):
    return ([f"  cell ${kind} {name}"] + [f"    parameter \\{k} {v}" for k, v in params]
            + [f"    connect \\{k} {v}" for k, v in ports] + ["  end"])


def initstate(name):
    return [f"  wire {name}"] + cell("initstate", f"{name}_cell", [("Y", name)])


def compare(name, a, b, width, init, enable=None):
    """name is high while a equals b, assumed in the initial state and asserted while enable."""
    lines = [f"  wire {name}"] + cell(
        "eq", f"{name}_cmp", [("A", a), ("B", b), ("Y", name)],
        [("A_SIGNED", 0), ("B_SIGNED", 0), ("A_WIDTH", width), ("B_WIDTH", width), ("Y_WIDTH", 1)])
    lines += cell("assume", f"{name}_start", [("A", name), ("EN", init)])
    return lines + (cell("assert", f"{name}_check", [("A", name), ("EN", enable)]) if enable else [])


def insert_cells(text, module, cells):
    end = text.index("\nend", text.index(f"module \\{module}"))
    return text[:end] + "\n" + "\n".join(cells) + text[end:]


def flop_bits(design):
    return {bit for cell_ in design["cells"].values() if "dff" in cell_["type"] or "dlatch" in cell_["type"]
            for bit in cell_["connections"].get("Q", []) if isinstance(bit, int)}


# MITERS

WRAPPER = """module jsd_miter_top (
    input logic i_clk,
    input logic i_rst_n{ports}
);

  logic first_r = 1'b1;
  logic trigger;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  miter u_miter (
      .in_i_clk  (i_clk),
      .in_i_rst_n(i_rst_n && !first_r),{connections}
      .trigger(trigger)
  );

  // ASSERTIONS
  always_comb begin
    if (!first_r) assert (!trigger);
  end

endmodule
"""


def build_miter(identity, module, params, row, dest):
    mutant = make_mutant(row, module, dest, mutated=identity != "M00")
    overrides = " ".join(f"-G {p}" for p in params)
    # Out-of-range selects give x. Both copies take them as zero, so an x
    # cannot make a false difference.
    result = yosys(dest, "miter", "\n".join([
        f"read_slang --ignore-assertions --ignore-timing -D JSD_MM {overrides} --top {module} "
        f"--top {module}{SUFFIX} " + " ".join(sources(mutant)),
        "setattr -mod -unset top", "proc", "flatten", "memory -nomap", "memory_map",
        "techmap t:$shiftx", "opt -fast", "setundef -zero",
        f"miter -equiv -flatten -make_outputs {module} {module}{SUFFIX} miter",
        "hierarchy -top miter", "opt_clean",
        f"write_rtlil {dest / 'miter.il'}", f"write_json {dest / 'miter.json'}"]))
    if result.returncode != 0:
        raise RuntimeError(f"yosys failed, see {dest / 'miter.log'}:\n{result.stderr[-2000:]}")

    # Flops without reset power up at any value, so both copies start from
    # one state, or even an unmutated copy would differ from its original.
    design = json.loads((dest / "miter.json").read_text())["modules"]["miter"]
    flops = flop_bits(design)
    names = design["netnames"]
    pairs = [(name, len(net["bits"])) for name, net in sorted(names.items())
             if name.startswith("gold.") and not net.get("hide_name")
             and "gate." + name[5:] in names and len(names["gate." + name[5:]]["bits"]) == len(net["bits"])
             and all(b in flops for b in net["bits"])]
    covered = {b for name, _ in pairs for b in names[name]["bits"]}
    gold_bits = {b for k, n in names.items() if k.startswith("gold.") for b in n["bits"]}
    cells = initstate("$tie_init")
    for index, (name, width) in enumerate(pairs):
        cells += compare(f"$tie_eq_{index}", f"\\{name}", f"\\gate.{name[5:]}", width, "$tie_init")
    text = insert_cells((dest / "miter.il").read_text(), "miter", cells)
    (dest / "miter.il").write_text(text)
    (dest / "tie.txt").write_text(f"{len(pairs)} flop wires tied, "
                                  f"{len((flops & gold_bits) - covered)} flop bits not tied\n")
    if identity in PAIRED:
        checks = [line for index in range(len(pairs)) for line in
                  cell("assert", f"$pair_assert_{index}", [("A", f"$tie_eq_{index}"), ("EN", "1'1")])]
        (dest / "miter_pairs.il").write_text(insert_cells(text, "miter", checks))

    inputs = [(name, len(p["bits"])) for name, p in design["ports"].items()
              if p["direction"] == "input"]
    if not {"in_i_clk", "in_i_rst_n"} <= {name for name, _ in inputs}:
        raise RuntimeError(f"{identity}: miter has no in_i_clk or in_i_rst_n")
    free = [name for name, _ in inputs if name not in ("in_i_clk", "in_i_rst_n")]
    (dest / "jsd_miter_top.sv").write_text(WRAPPER.format(
        ports="".join(f",\n    input logic [{width - 1}:0] {name}" for name, width in inputs
                      if name in free),
        connections="".join(f"\n      .{name}({name})," for name in free)))


def check_miter(identity, rows, dest):
    module, params, _, row_id = CASES[identity]
    row = table_row(rows, row_id) if row_id else {"id": identity, "file": f"rtl/core/{module}.sv"}
    build_miter(identity, module, params, row, dest)
    pairs = identity in PAIRED
    prove_il = "miter_pairs.il" if pairs else "miter.il"
    (dest / "miter.sby").write_text(sby_text(
        tasks=["bmc", "prove"],
        options=["bmc: mode bmc", f"bmc: depth {BMC_DEPTH}", "prove: mode prove",
                 "prove: depth 4" if pairs else "", f"bmc: timeout {RUN_LIMIT}",
                 f"prove: timeout {TIME_LIMIT if pairs else RUN_LIMIT}"],
        engines=[f"bmc: abc bmc3 -T {TIME_LIMIT}",
                 f"prove: {'smtbmc yices' if pairs else f'abc pdr -T {TIME_LIMIT}'}"],
        script=["bmc: read_rtlil miter.il", f"prove: read_rtlil {prove_il}",
                "read -formal jsd_miter_top.sv", "prep -top jsd_miter_top"],
        files=["miter.il", "jsd_miter_top.sv", prove_il if pairs else ""]))
    bmc, prove = sby(dest, "miter", tasks=("bmc", "prove"))
    bmc = bmc_status(dest / "miter_bmc", bmc)
    times = f"bmc {sby_times(dest / 'miter_bmc')}, proof {sby_times(dest / 'miter_prove')}"
    if prove == "PASS":
        return ("equivalent", f"{'k-induction on the pairing' if pairs else 'abc pdr'}, full proof "
                f"(bmc {bmc}), {times}")
    if bmc == "FAIL" or (prove == "FAIL" and not pairs):
        task = "bmc" if bmc == "FAIL" else "prove"
        return ("different", f"trace {shown(dest / f'miter_{task}' / 'engine_0' / 'trace.vcd')}, "
                f"{times}")
    return "undecided", f"bmc {bmc} at depth {BMC_DEPTH}, proof {prove}, {times}"


# STRUCTURAL PROOFS

def structural_script(identity, module, unpaired, mutant, dest):
    guards = GUARDS.get(identity)
    macros = sorted({Path(f).stem for f in file_list("macros/jsd_macros_sim.f")
                     if Path(f).stem.startswith(("fakeram", "fakeregfile"))})
    macros += STRUCT_BLACKBOXES.get(identity, [])
    (dest / "unpaired.txt").write_text("".join(name + "\n" for name in unpaired))
    blacklist = f"-blacklist {dest / 'unpaired.txt'} " if unpaired else ""
    keep_apart = ""
    if guards:
        # The drivers of the guarded registers stay apart, or equiv_struct
        # would merge them backwards from a merged reader.
        names = [f"w:{register}_{side}" for register in guards for side in ("gold", "gate")]
        keep_apart = " * " + " ".join(names) + " %u" * (len(names) - 1) + " %ci1 %d"
    # The macros stay black boxes. equiv_make merges the two copies of each
    # and pairs its input pins, so their contents are never compared.
    return "\n".join([
        "read_slang --ignore-assertions --ignore-timing -D JSD_MM "
        + " ".join(f"--blackboxed-module {m}" for m in macros)
        + f" --top {module} --top {module}{SUFFIX} " + " ".join(sources(mutant)),
        "setattr -mod -unset top", "proc", "flatten", "opt_clean", "memory -nomap", "memory_map",
        "opt -fast",
        f"equiv_make {blacklist}{module} {module}{SUFFIX} equiv",
        "hierarchy -top equiv",
        "equiv_struct -icells " + " ".join(f"-fwonly {c}" for c in FORWARD_ONLY) + keep_apart,
        "equiv_status", "equiv_simple -seq 0", "equiv_status", f"equiv_simple -seq {STRUCT_SEQ}",
        *(["equiv_status", "equiv_remove", f"write_rtlil {dest / 'left.il'}"]
          if guards else ["equiv_status -assert"]),
        ""])


def guard_proof(identity, dest, guards):
    """Prove the pairs left by equiv_simple, and the guarded registers, by k-induction.

    Every $equiv cell left becomes an assertion that its two sides are equal,
    with its output taken from the design. Each side of a pair or guarded
    register is assumed equal in the initial state. Returns the status word
    and the number of pairs asserted.
    """
    text = (dest / "left.il").read_text()
    equiv = re.compile(r"^  cell \$equiv (\S+)\n    connect \\A (.+)\n    connect \\B (.+)\n"
                       r"    connect \\Y (.+)\n  end\n", flags=re.M)
    pairs = [(a, b, y) for _, a, b, y in equiv.findall(text)]
    text = equiv.sub("", text)
    checks = initstate("$guard_init")
    for index, (a, b, y) in enumerate(pairs):
        checks += compare(f"$guard_eq_{index}", a, b, 1, "$guard_init", "1'1")
        checks.append(f"  connect {y} {a}")
    declared = {name: int(width or 1) for width, name in
                re.findall(r"^  wire (?:width (\d+) )?(?:\S+ \d+ )*(\S+)$", text, flags=re.M)}
    for offset, (register, guard) in enumerate(guards.items()):
        gold, gate = f"\\{register}_gold", f"\\{register}_gate"
        if gold not in declared or gate not in declared:
            raise RuntimeError(f"{identity}: {register} is not left unpaired in both units")
        checks += compare(f"$guard_eq_{len(pairs) + offset}", gold, gate, declared[gold],
                          "$guard_init", "1'1" if guard is None else f"\\{guard}")
    (dest / "guard.il").write_text(
        insert_cells(text.replace("module \\equiv", "module \\miter"), "miter", checks))
    script = "hierarchy -top miter\ncutpoint -blackbox"
    return sby(dest, "guard", prove_sby("guard.il", GUARD_DEPTH, script)), len(pairs)


def check_structural(identity, rows, dest):
    row_id, module, unpaired, _ = STRUCTURAL[identity]
    start = time.monotonic()
    mutant = make_mutant(table_row(rows, row_id), module, dest)
    try:
        result = yosys(dest, "equiv", structural_script(identity, module, unpaired, mutant, dest),
                       LONG_LIMIT)
    except subprocess.TimeoutExpired:
        return "undecided", f"stopped at the {LONG_LIMIT} s limit"
    log = dest / "equiv.log"
    text = log.read_text() if log.exists() else ""
    status = re.findall(r"Of those cells (\d+) are proven and (\d+) are unproven", text)
    where = shown(log)
    if not status:
        return "error", f"no equiv_status result, see {where}"
    proved, left = (int(n) for n in status[-1])
    final = text[text.rfind("Executing EQUIV_STATUS"):]
    if identity in GUARDS:
        if result.returncode != 0 or not (dest / "left.il").exists():
            return "error", f"the pairing stopped, see {where}"
        verdict, asserted = guard_proof(identity, dest, GUARDS[identity])
        seconds = round(time.monotonic() - start)
        guarded = ", ".join(r + (f" while {g}" if g else "") for r, g in GUARDS[identity].items())
        if verdict == "PASS":
            return ("equivalent", f"{proved} pairs proved by equiv_simple, {asserted} pairs and "
                    f"{guarded} by k-induction to depth {GUARD_DEPTH}, {seconds} s")
        return (undecided(verdict, "unproved guard"), f"k-induction {verdict} on {asserted} pairs and "
                f"{guarded}, {seconds} s, see {shown(dest / 'guard')}")
    seconds = round(time.monotonic() - start)
    if result.returncode == 0 and left == 0 and "Equivalence successfully proven!" in final:
        merged = int(status[0][0])
        one_cycle = int(status[1][0]) - merged
        return ("equivalent", f"{proved} pairs: {merged} merged, {one_cycle} proved within one "
                f"cycle, {proved - merged - one_cycle} with the cycle before, {seconds} s")
    names = sorted(set(re.findall(r"Unproven \$equiv \S+ \\(\S+)_gold", final)))
    return "unproved " + ",".join(names), f"{left} of {proved + left} pairs unproved, {seconds} s, see {where}"


# PROOFS UNDER AN INVARIANT

def check_invariant(identity, rows, dest):
    """Both units in the harness of a formal job, whose proved assertions become assumptions.

    Every register of the mutant is asserted equal to its namesake and tied
    at the start, except the masked ones, which the miter module compares.
    """
    row_id, module, miter, job, params, _ = INVARIANT[identity]
    mutant = make_mutant(table_row(rows, row_id), module, dest)

    # harness of the job
    name, task = job.split(":")
    folder = ROOT / "dv" / "formal"
    text = (folder / f"jsd_{name}.sby").read_text()
    files = [str((folder / f.strip()).resolve()) for f in text[text.index("[files]") + 7:].splitlines()
             if f.strip()]
    script = [line[len(task) + 2:] for line in text.splitlines() if line.startswith(f"{task}: ")]
    rtl = [f for f in files if "/rtl/" in f]
    if SOURCE_ROOT != ROOT:
        rtl = [str(SOURCE_ROOT / Path(f).relative_to(ROOT)) for f in rtl]
    harness = [f for f in files if "/rtl/" not in f and not f.endswith("_check.sv")]
    reads = [line.split() for line in script if line.startswith("read_slang")]
    connects = [line.split() for line in script if line.startswith("connect -set")]
    if len(reads) != 2 or not connects:
        return "error", f"no harness found in the job {job}"
    defines = [word for index, word in enumerate(reads[1])
               if word == "-D" or (index > 0 and reads[1][index - 1] == "-D")]

    start = time.monotonic()
    lines = [
        "read_slang --ignore-assertions --ignore-timing --no-synthesis-define "
        "--blackboxed-module jsd_ram_2p " + " ".join(rtl + [str(f) for f in mutant])
        + f" --top {module} --top {module}{SUFFIX} -G ENGINES=2",
        "read_slang " + " ".join(defines) + " "
        + " ".join([f for f in rtl if f.endswith("_pkg.sv")] + harness
                   + [str(Path(__file__).parent / f"{miter}.sv")]) + f" --top {miter}"
        + "".join(f" -G {p}" for p in params),
        f"hierarchy -top {miter}", "proc", "flatten",
        # the job proved the harness's assertions
        f"chformal -assert2assume {miter}/u_gold.*",
        "memory_map"]
    lines += [f"connect -set u_gold.{a} u_gold.{b}" for _, _, a, b in connects]
    lines += [f"connect -set {a} {b}" for a, b in MITER_NETS]
    # The RAM outputs are cut only now, so that the mutant's read data is
    # taken from the design's and not from a free value of its own.
    lines += ["cutpoint -blackbox", f"prep -top {miter}", "opt -full", "techmap t:$shiftx",
              "opt -fast", "setundef -anyseq", f"write_rtlil {dest / 'model.il'}",
              f"write_json {dest / 'model.json'}", ""]
    if yosys(dest, "model", "\n".join(lines)).returncode != 0:
        return "error", f"the miter did not build, see {shown(dest / 'model.log')}"
    design = json.loads((dest / "model.json").read_text())["modules"][miter]
    asserted = pair_registers(identity, dest, design, miter)
    verdict = sby(dest, "miter", prove_sby("pairs.il", INVARIANT_DEPTH, f"prep -top {miter}"))
    seconds = round(time.monotonic() - start)
    if verdict == "PASS":
        return ("equivalent", f"{asserted} registers paired and the masked rows, by k-induction "
                f"to depth {INVARIANT_DEPTH} under {job}, {seconds} s")
    return (undecided(verdict, "different"),
            f"k-induction {verdict}, {seconds} s, see {shown(dest / 'miter')}")


def pair_registers(identity, dest, design, top):
    """Assert each register of the mutant equal to the design's and tie their start.

    A masked register, and any other name of its bits, is only tied.
    Returns the number of registers asserted.
    """
    flops = flop_bits(design)
    names = design["netnames"]
    gold, gate = GOLD + ".", MUT + "."
    missing = [m for m in MASKED if gold + m not in names or gate + m not in names]
    masked_bits = {b for register in MASKED for side in (gold, gate)
                   for b in names.get(side + register, {}).get("bits", []) if isinstance(b, int)}

    # A bit is compared when it is a flop or a constant in each unit and a
    # flop in at least one, because the optimizer may make a bit constant in
    # one unit only, and leaves bits that nothing reads undriven.
    def plain(bit):
        return bit in flops or isinstance(bit, str)

    cells = initstate("$pair_init")
    asserted = index = 0
    for name, net in sorted(names.items()):
        base = name[len(gold):]
        twin = names.get(gate + base)
        if not name.startswith(gold) or net.get("hide_name") or twin is None or \
                len(twin["bits"]) != len(net["bits"]):
            continue
        kept = [i for i, (a, b) in enumerate(zip(net["bits"], twin["bits"]))
                if plain(a) and plain(b) and (a in flops or b in flops)
                and (base in MASKED or (a not in masked_bits and b not in masked_bits))]
        if not kept:
            continue
        sides = ["{ " + " ".join(f"\\{side}{base} [{i}]" for i in reversed(kept)) + " }"
                 for side in (gold, gate)]
        cells += compare(f"$pair_eq_{index}", *sides, len(kept), "$pair_init",
                         None if base in MASKED else "1'1")
        asserted += base not in MASKED
        index += 1
    text = (dest / "model.il").read_text()
    (dest / "pairs.il").write_text(insert_cells(text, top, cells))
    if missing:
        raise RuntimeError(f"{identity}: masked registers not found: {', '.join(missing)}")
    return asserted


def main():
    global SOURCE_ROOT, WORK
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--ids", help="comma-separated ids, default all")
    parser.add_argument("--tree", help="take the RTL from this checkout instead of this one")
    parser.add_argument("--jobs", type=int, default=0, help="ids checked at once, default all")
    parser.add_argument("--build-dir", default="build")
    args = parser.parse_args()
    WORK = ROOT / args.build_dir / "muteq" / "run"
    if args.tree:
        SOURCE_ROOT = Path(args.tree).resolve()
    for tool in ("yosys", "sby"):
        if shutil.which(tool) is None:
            print(f"{tool} is not installed, so no mutant can be checked")
            return 1
    # id: (check, unit, expected verdict)
    checks = {**{i: (check_miter, c[0], c[2]) for i, c in CASES.items()},
              **{i: (check_structural, c[1], "unproved " + ",".join(c[3]) if c[3] else "equivalent")
                 for i, c in STRUCTURAL.items()},
              **{i: (check_invariant, c[1], c[5]) for i, c in INVARIANT.items()}}
    chosen = args.ids.split(",") if args.ids else list(checks)
    unknown = [i for i in chosen if i not in checks]
    if unknown:
        print(f"unknown ids: {', '.join(unknown)}")
        return 1

    rows = {row["id"]: row for row in read_tsv(TABLE)}

    def check(identity):
        try:
            return checks[identity][0](identity, rows, fresh(identity))
        except RuntimeError as error:
            return "error", str(error)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs or len(chosen)) as pool:
        outcomes = list(pool.map(check, chosen))
    failed = 0
    for identity, (verdict, detail) in zip(chosen, outcomes):
        expect = checks[identity][2]
        failed += verdict != expect
        print(f"{identity} {checks[identity][1]:14} {verdict:11} expected {expect:11} ({detail})",
              flush=True)
    print(f"{len(chosen) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

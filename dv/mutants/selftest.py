#!/usr/bin/env python3
"""Check the build check of run.py on files that only one build compiles."""
import argparse
import sys

import run

SIM = "default"


def statement(file):
    """A row that leaves the first continuous assignment of the file unchanged."""
    for number, line in enumerate((run.ROOT / file).read_text().splitlines(), 1):
        text = line.strip()
        if text.startswith("assign ") and text.endswith(";"):
            return dict(file=file, line=str(number), old=text, new=text)
    raise SystemExit(f"no continuous assignment in {file}")


def broken(row, identity, test):
    """The row with its statement cut short of its semicolon, a syntax fault."""
    return dict(row, id=identity, new=row["old"][:-1].rstrip() + " +;", test=test)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default="build")
    args = parser.parse_args()
    run.set_build_dir(args.build_dir, "mutants-selftest")
    run.WORK.mkdir(parents=True, exist_ok=True)
    run.copy_tree(run.SNAPSHOT, run.ROOT)

    stream_row = statement("rtl/core/jsd_sif_in.sv")
    mm_row = statement("rtl/core/jsd_dma_rd.sv")
    results = []

    # FAULT IN ONE BUILD ONLY
    # Without the stream build's check, unit_sif fails to compile and the
    # row would count as killed.
    for row, test, variant in ((broken(stream_row, "S01", "unit_sif"), "unit_sif", "stream"),
                               (broken(mm_row, "S02", "unit_dma"), "unit_dma", "mm")):
        outcome, detail = run.judge(row, SIM, probe=False)
        passed = outcome == "does not build" and detail.startswith(f"{variant} build:")
        results.append(passed)
        print(f"{'PASS' if passed else 'FAIL'} {row['id']} syntax fault in {row['file']}, "
              f"test {test}: {outcome} ({detail}), expected does not build in the {variant} build")

    # UNCHANGED FILE
    # The same copy without the fault must pass the check, so that the check
    # can also say yes.
    dest = run.WORK / "S03"
    run.copy_tree(dest)
    variants = run.builds_of(dest, stream_row["file"])
    ok, detail = run.builds(dest, variants, SIM)
    passed = ok and variants == ["stream"]
    results.append(passed)
    found = "builds" if ok else f"does not build ({detail})"
    print(f"{'PASS' if passed else 'FAIL'} S03 unchanged {stream_row['file']} in the builds "
          f"{', '.join(variants) or 'none'}: {found}, expected builds in the stream build only")

    print(f"mutant runner check: {sum(results)} of {len(results)} cases as expected")
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Sort every row of the mutant table by the runs and proofs of one make mutants."""
import argparse
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def read_pairs(path, what):
    if not path.exists():
        sys.exit(f"mutants: no {what} results in {path}, so the run counts as failed")
    pairs = {}
    for line in path.read_text().splitlines():
        if line.strip():
            ident, result = line.split("\t")[:2]
            pairs[ident] = result
    return pairs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--waivers", default=str(ROOT / "dv/mutants/waivers.tsv"))
    parser.add_argument("--runs", required=True, help="results of run.py")
    parser.add_argument("--proofs", required=True, help="results of the equivalence proofs")
    args = parser.parse_args()

    table = [line.split("\t")[0] for line in Path(args.table).read_text().splitlines()
             if line.strip() and not line.startswith("#")]
    waivers = {}
    for line in Path(args.waivers).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            ident, status, _ = line.split("\t")
            waivers[ident] = status
    runs = read_pairs(Path(args.runs), "simulation")
    proofs = read_pairs(Path(args.proofs), "proof")

    counts = dict.fromkeys(("killed", "proved", "waived", "known", "failed"), 0)
    for ident in table:
        result = runs.get(ident, "not run")
        status = waivers.get(ident)
        if result == "killed":
            counts["killed"] += 1
        elif result != "survived":
            # a row that did not run to its end is no survivor, whatever its status
            print(f"{ident}: {result}")
            counts["failed"] += 1
        elif status == "proved":
            if proofs.get(ident) == "equivalent":
                counts["proved"] += 1
            else:
                print(f"{ident}: survived, and its proof {proofs.get(ident, 'did not run')}")
                counts["failed"] += 1
        elif status in ("waived", "known"):
            counts[status] += 1
        else:
            print(f"{ident}: survived")
            counts["failed"] += 1

    for ident in sorted(set(waivers) - set(table)):
        print(f"{ident}: in waivers.tsv but not in the table")
        counts["failed"] += 1
    waived = sum(1 for status in waivers.values() if status == "waived")
    if waived > 2:
        print(f"{waived} rows waived, where at most two may be")
        counts["failed"] += 1

    print(f"mutants: {len(table)} rows, " + ", ".join(f"{n} {name}" for name, n in counts.items()))
    sys.exit(1 if counts["failed"] else 0)


if __name__ == "__main__":
    main()

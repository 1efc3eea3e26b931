#!/usr/bin/env python3
"""Draw mutant lines from the RTL units and append them to the mutant table."""
import argparse
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
NOTE = "# deliberate test bugs: run.py applies each row to a copy of the repository, never to the design itself\n"
HEADER = NOTE + "id\tunit\tkind\tfile\tline\told\tnew\ttest\n"

UNITS = {
    "ingress": ("rtl/ingress", "test-ingress"),
    "admission": ("rtl/admission", "test-admission"),
    "replicator": ("rtl/replicator", "test-weight"),
    "voq": ("rtl/voq", "test-voq"),
    "weight": ("rtl/weight", "test-weight"),
    "sched": ("rtl/sched", "test-sched"),
    "xbar": ("rtl/xbar", "test-ingress"),
    "egress": ("rtl/egress", "test-egress"),
    "csr": ("rtl/csr", "test-egress"),
}

# fixed operator list, tried in this order on each drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=[^=])", "<"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r">=", ">"),
    (r"(?<![-=>])>(?![>=])", ">="),
    (r"\+ ", "- "),
    (r"- ", "+ "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"\^", "&"),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|req|enable|state|fence|pend|credit|full|empty|last|first)\b|==|!=|&&|\|\|")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|parameter|localparam|typedef|function|endfunction|end\b|begin\b|else\s*$|assert|cover|property|bind|\)|\(|`)")


def added_lines(path, since):
    # line numbers that the working tree adds or changes against an older revision
    diff = subprocess.run(["git", "diff", "-U0", since, "--", str(path)], cwd=ROOT, capture_output=True, text=True, check=True)
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff.stdout, re.M):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + count))
    return numbers


def candidate_lines(since=None):
    rows = []
    for unit, (folder, test) in UNITS.items():
        for path in sorted((ROOT / folder).glob("*.sv")):
            if path.name.endswith("_checker.sv"):
                continue
            fresh = added_lines(path, since) if since else None
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                if fresh is not None and number not in fresh:
                    continue
                if SKIP.match(text) or not text.strip():
                    continue
                if "$error" in text or "$fatal" in text or ": g_" in text:
                    continue
                if mutate(text) is not None:
                    kind = "control" if CONTROL.search(text) else "data"
                    rows.append((unit, kind, str(path.relative_to(ROOT)), number, text, test))
    return rows


# the left side and operator of an assignment are never mutated
ASSIGNMENT = re.compile(r"^\s*(?:(?:else\s+)?(?:if|for)\s*\(.*?\)\s*)?(?:assign\s+)?[A-Za-z_][\w.\[\]:+\-*' ]*?\s(?:<=|=)\s")


def mutate(text):
    match = ASSIGNMENT.match(text)
    start = match.end() if match else 0
    for pattern, replacement in OPERATORS:
        found = re.search(pattern, text[start:])
        if found:
            begin = start + found.start()
            end = start + found.end()
            return text[:begin] + replacement + text[end:]
    return None


def shuffled(items, seed):
    source = ROOT / "build" / "mutant-seed"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((seed * 4096).encode())
    keys = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(["shuf", f"--random-source={source}"], input=keys, capture_output=True, text=True, check=True)
    return [items[int(line)] for line in result.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="mafra-voq-mutants")
    parser.add_argument("--since", help="draw only lines added or changed since this revision")
    arguments = parser.parse_args()

    existing = [line for line in TABLE.read_text().splitlines() if not line.startswith(("#", "id\t"))] if TABLE.exists() else []
    taken = {(row.split("\t")[3], row.split("\t")[4]) for row in existing}
    candidates = [row for row in candidate_lines(arguments.since) if (row[2], str(row[3])) not in taken]
    order = shuffled(candidates, arguments.seed)
    control = [row for row in order if row[1] == "control"]
    data = [row for row in order if row[1] == "data"]
    half = arguments.count // 2
    picked = control[:half] + data[: arguments.count - half]
    if len(picked) < arguments.count:
        picked += [row for row in control[half:]][: arguments.count - len(picked)]

    lines = existing[:]
    # rows whose lines are gone leave the table, so numbering continues after the highest id
    next_id = max((int(row.split("\t")[0][1:]) for row in existing), default=0) + 1
    for unit, kind, file, number, text, test in picked:
        new = mutate(text)
        lines.append("\t".join([f"M{next_id:02d}", unit, kind, file, str(number), text.strip(), new.strip(), test]))
        next_id += 1
    TABLE.write_text(HEADER + "\n".join(lines) + "\n")
    print(f"{len(picked)} rows added, {len(lines)} in the table")


if __name__ == "__main__":
    main()

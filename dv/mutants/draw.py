#!/usr/bin/env python3
"""Draw mutant lines of one unit with shuf and append them to the table."""

import argparse
import hashlib
import pathlib
import re
import subprocess
import sys
import tempfile

TABLE = pathlib.Path("dv/mutants/table.tsv")
SEED_TEXT = "geldrop-rdma mutants"
HEADER = (
    "# Deliberate test bugs. Each row is applied by dv/mutants/run.sh to a copy of the RTL "
    "under build/mutants/, never to the product.\n"
    "id\tunit\tfile\tline\told\tnew\ttest\tcontrol\n"
)
SKIP = re.compile(
    r"^(//|/\*|\*|`|\.|module\b|endmodule\b|function\b|endfunction\b|task\b|endtask\b|"
    r"package\b|endpackage\b|import\b|typedef\b|parameter\b|localparam\b|input\b|output\b|"
    r"inout\b|logic\b|wire\b|reg\b|bit\b|int\b|genvar\b|begin\b|end\b|else\b|case\b|"
    r"unique\b|priority\b|endcase\b|default\b|always_ff\b|always_comb\b|initial\b|"
    r"generate\b|endgenerate\b|[)];?$|[}];?$)"
)
CONTROL = re.compile(
    r"valid|ready|_en\b|\ben\b|count|ptr|state|pending|sop|eop|done|grant|req|load|full|"
    r"empty|bypass|push|pop|wr\b|rd\b|write|read|mask|strb|overlap|same_word"
)
CONTROL_OPERATORS = {"eq-to-ne", "ne-to-eq", "lt-to-le", "gt-to-ge", "and-to-or", "or-to-and",
                     "invert-condition", "drop-bang"}


def swap_constant(match):
    return "1'b1" if match.group(0) == "1'b0" else "1'b0"


# Fixed operator list: name, pattern, replacement (first match on the line)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("lt-to-le", r"(?<![<])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![-=>|])>(?![>=])", ">="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("bitor-to-bitand", r"(?<![|])\|(?![|=\->])", "&"),
    ("bitand-to-bitor", r"(?<![&])&(?![&=])", "|"),
    ("plus-to-minus", r"(?<![+])\+(?![+:=])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:=>])", "+"),
    ("plus-one-to-two", r"\+ 1('b1|'d1)?\b", "+ 2"),
    ("swap-zero-one", r"1'b[01]", swap_constant),
    ("drop-tilde", r"~(?![&|^])", ""),
    ("drop-bang", r"!(?!=)", ""),
    ("invert-condition", None, None),
]


def invert_condition(code):
    start = code.find("if (")
    if start < 0:
        return None
    depth = 0
    for index in range(start + 3, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            condition = code[start + 4:index]
            return code[:start] + f"if (!({condition}))" + code[index + 1:]
    return None


def mutations(text):
    code, _, comment = text.partition("//")
    results = {}
    for name, pattern, replacement in OPERATORS:
        if pattern is None:
            new = invert_condition(code)
        else:
            new = re.sub(pattern, replacement, code, count=1)
        if new and new != code:
            results[name] = (new + ("//" + comment if comment else "")).rstrip()
    return results


def seed_file(directory, label):
    path = pathlib.Path(directory) / (hashlib.sha256(label.encode()).hexdigest()[:16] + ".bin")
    with open(path, "wb") as out:
        for block in range(4096):
            out.write(hashlib.sha256(f"{SEED_TEXT}:{label}:{block}".encode()).digest())
    return path


def shuffle(items, directory, label):
    source = seed_file(directory, label)
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def unit_files(unit):
    folder = pathlib.Path("rtl") / unit
    if folder.is_dir():
        return sorted(folder.glob("*.sv"))
    common = pathlib.Path("rtl/common") / f"gdr_{unit}.sv"
    if common.exists():
        return [common]
    sys.exit(f"draw: no RTL for unit {unit}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit")
    parser.add_argument("count", type=int)
    parser.add_argument("--test", help="bench expected to fail (default: the unit name)")
    args = parser.parse_args()
    test = args.test or args.unit

    if not TABLE.exists():
        TABLE.write_text(HEADER)
    rows = [line.split("\t") for line in TABLE.read_text().splitlines()
            if line and not line.startswith("#") and not line.startswith("id\t")]
    taken = {(row[2], row[3]) for row in rows}
    next_id = max((int(row[0][1:]) for row in rows), default=0) + 1

    # Candidate lines: code with at least one operator that applies
    candidates = {}
    for path in unit_files(args.unit):
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            stripped = text.strip()
            if not stripped or SKIP.match(stripped) or "$error" in stripped:
                continue
            if (str(path), str(number)) in taken:
                continue
            options = mutations(stripped)
            if options:
                candidates[f"{path}:{number}"] = (path, number, stripped, options)
    if len(candidates) < args.count:
        sys.exit(f"draw: only {len(candidates)} candidate lines in {args.unit}")

    with tempfile.TemporaryDirectory() as directory:
        drawn = shuffle(sorted(candidates), directory, f"lines:{args.unit}")[:args.count]
        new_rows = []
        for key in drawn:
            path, number, old, options = candidates[key]
            operator = shuffle(sorted(options), directory, f"operator:{key}")[0]
            control = "yes" if operator in CONTROL_OPERATORS or CONTROL.search(old) else "no"
            new_rows.append([f"M{next_id:03d}", args.unit, str(path), str(number), old,
                             options[operator], test, control])
            next_id += 1

    with open(TABLE, "a") as out:
        for row in new_rows:
            out.write("\t".join(row) + "\n")
            print("draw: " + " | ".join(row))
    return 0


if __name__ == "__main__":
    sys.exit(main())

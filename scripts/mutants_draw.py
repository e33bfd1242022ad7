#!/usr/bin/env python3
"""Draw the one-line RTL faults of the mutation check into dv/tests/cases/mutants.tsv."""
import argparse
import hashlib
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/tests/cases/mutants.tsv"
RANDOM = ROOT / "dv/tests/cases/mutants.random"
UNITS = ["rx", "arb", "book", "recov", "syst", "dec", "csr"]
TOTAL = 30
CONTROL_TOTAL = 15

# Placeholder test per unit; the catching test of each row is chosen by hand after the draw
DEFAULT_TEST = {
    "rx": "tb header_errors 1",
    "arb": "tb ab_dup 1",
    "book": "unit/book random_seed1",
    "recov": "tb gap_expiry 1",
    "syst": "unit/syst random_books_1",
    "dec": "tb startup 1",
    "csr": "tb startup 1",
}

DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|int|integer|input|output|inout|parameter|localparam|typedef|"
    r"import|module|endmodule|function|endfunction|task|endtask|genvar|struct|enum|package)\b")
CONTROL = re.compile(r"\b(if|case|casez|unique|priority)\b|valid|ready|state|==|!=|&&|\|\|")


def operators(code):
    """Every fault the fixed operator list offers for one line, as (name, new code)."""
    # Keep a nonblocking or continuous assignment's own operator out of reach
    head = ""
    body = code
    match = re.match(r"^(\s*(assign\s+)?[\w.\[\]:+\-\s']+?(<=|=)(?!=))", code)
    if match:
        head, body = code[:match.end()], code[match.end():]
    found = []

    def swap(name, pattern, replacement):
        hit = re.search(pattern, body)
        if hit:
            text = replacement(hit) if callable(replacement) else hit.expand(replacement)
            new_body = body[:hit.start()] + text + body[hit.end():]
            found.append((name, head + new_body))

    swap("eq_to_ne", r"==", "!=")
    swap("ne_to_eq", r"!=", "==")
    # A bare <= after an if or else is an assignment, so only one inside parentheses is a compare
    nested = r"<=" if head else r"<=(?=[^()]*\))"
    swap("le_to_lt", nested, "<")
    swap("lt_to_le", r"(?<![<=])<(?![<=])", "<=")
    swap("ge_to_gt", r">=", ">")
    swap("gt_to_ge", r"(?<![>=\-])>(?![>=])", ">=")
    swap("and_to_or", r"&&", "||")
    swap("or_to_and", r"\|\|", "&&")
    swap("plus_one_to_minus_one", r"\+ 1\b", "- 1")
    swap("minus_one_to_plus_one", r"- 1\b", "+ 1")
    swap("bit_flip", r"1'b([01])", lambda m: "1'b" + ("1" if m.group(1) == "0" else "0"))
    swap("fill_flip", r"'([01])(?![\w'])", lambda m: "'" + ("1" if m.group(1) == "0" else "0"))
    swap("invert_condition", r"\bif \((.*)\)(\s*(begin)?\s*)$", r"if (!(\1))\2")
    swap("index_off_by_one", r"\[([a-z_][\w]*)\]", r"[\1 + 1]")
    swap("bitand_to_bitor", r"(?<![&|])&(?![&|=])", "|")
    swap("bitor_to_bitand", r"(?<![&|])\|(?![&|=])", "&")
    swap("plus_to_minus", r"(?<=\s)\+(?=\s)", "-")
    return [(name, new) for name, new in found if new != code]


def candidates(path):
    """Lines of one file that may carry a fault, with their class."""
    rows = []
    hidden = 0
    for number, text in enumerate(path.read_text().splitlines(), 1):
        code = text.rstrip()
        stripped = code.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            hidden += 1
        if hidden:
            if stripped.startswith("`endif"):
                hidden -= 1
            continue
        if (not stripped or stripped.startswith("//") or stripped.startswith("`")
                or DECLARATION.match(code) or "//" in stripped or "\t" in code
                or re.search(r"\b(for|assert|assume|cover|property|unused|rst_n)\b", stripped)):
            continue
        faults = operators(code)
        if not faults:
            continue
        kind = "control" if CONTROL.search(stripped) else "datapath"
        rows.append((number, code, kind, faults))
    return rows


def quotas(sizes):
    """Each unit's share of the faults by line count, split between control and datapath."""
    total = sum(sizes.values())
    exact = {unit: TOTAL * sizes[unit] / total for unit in UNITS}
    share = {unit: int(exact[unit]) for unit in UNITS}
    for unit in sorted(UNITS, key=lambda u: exact[u] - share[u], reverse=True):
        if sum(share.values()) == TOTAL:
            break
        share[unit] += 1
    control = {unit: share[unit] // 2 for unit in UNITS}
    for unit in sorted(UNITS, key=lambda u: share[u] % 2, reverse=True):
        if sum(control.values()) == CONTROL_TOTAL:
            break
        control[unit] += 1
    return {(unit, "control"): control[unit] for unit in UNITS} | {
        (unit, "datapath"): share[unit] - control[unit] for unit in UNITS}


def listing_pool():
    """Every candidate line of every unit, and the line count of each unit."""
    pool = {}
    sizes = {unit: 0 for unit in UNITS}
    for unit in UNITS:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            if path.name.endswith("_pkg.sv"):
                continue
            sizes[unit] += len(path.read_text().splitlines())
            for number, code, kind, faults in candidates(path):
                key = f"{path.relative_to(ROOT)}:{number}"
                pool[key] = (unit, kind, code, faults)
    return pool, sizes


def shuffled(keys, source):
    listing = "\n".join(keys) + "\n"
    return subprocess.run(["shuf", f"--random-source={source}"], input=listing, text=True,
                          capture_output=True, check=True).stdout.split()


def head_commit():
    return subprocess.run(["git", "-C", str(ROOT), "rev-parse", "--short", "HEAD"],
                          capture_output=True, text=True, check=True).stdout.strip()


def append(count, seed, dry_run):
    """Draw count more rows on a seed, leaving the rows already in the table as they are."""
    if not TABLE.exists():
        sys.exit(f"{TABLE.relative_to(ROOT)} does not exist; draw the table first")
    changed = subprocess.run(["git", "-C", str(ROOT), "status", "--porcelain", "rtl"],
                             capture_output=True, text=True, check=True).stdout
    if changed.strip():
        sys.exit("rtl/ has changes that are not committed, so the line numbers would name no commit")
    text = TABLE.read_text()
    rows = [line.split("\t") for line in text.splitlines()
            if line and not line.startswith("#") and not line.startswith("id\t")]
    taken = {(row[3], row[6]) for row in rows}
    have = {}
    for row in rows:
        have[(row[1], row[2])] = have.get((row[1], row[2]), 0) + 1

    pool, sizes = listing_pool()
    wanted = {key: max(0, share - have.get(key, 0)) for key, share in quotas(sizes).items()}

    # The seed is stretched into the byte stream that shuf reads, so a draw can be repeated
    stream = b"".join(hashlib.sha256(f"{seed}:{block}".encode()).digest() for block in range(4096))
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream)
        source.flush()
        drawn = shuffled(pool, source.name)

    # Units below their share of a class go first, then any unit, and the two classes are kept
    # at their totals
    classes = {"control": CONTROL_TOTAL, "datapath": TOTAL - CONTROL_TOTAL}
    for row in rows:
        classes[row[2]] -= 1
    picked = []
    for by_unit, by_class in ((True, True), (False, True), (False, False)):
        for key in drawn:
            if len(picked) == count:
                break
            unit, kind, code, faults = pool[key]
            path, number = key.split(":")
            if (path, code.strip()) in taken or key in picked:
                continue
            if (by_unit and wanted[(unit, kind)] <= 0) or (by_class and classes[kind] <= 0):
                continue
            wanted[(unit, kind)] -= 1
            classes[kind] -= 1
            picked.append(key)

    first = max(int(row[0][1:]) for row in rows) + 1
    lines = []
    for index, key in enumerate(picked):
        unit, kind, code, faults = pool[key]
        path, number = key.split(":")
        name, new = faults[(len(rows) + index) % len(faults)]
        lines.append("\t".join([f"m{first + index:02d}", unit, kind, path, number, name,
                                code.strip(), new.strip(), DEFAULT_TEST[unit], "-"]))
    note = (f"# Rows m{first:02d} to m{first + len(picked) - 1:02d} added at commit {head_commit()} "
            f"with seed {seed}, whose files their line numbers refer to.")
    if dry_run:
        print(note)
        print("\n".join(lines))
        return
    header, body = [], []
    for line in text.splitlines():
        (header if line.startswith("#") else body).append(line)
    TABLE.write_text("\n".join(header + [note] + body + lines) + "\n")
    print(f"added {len(lines)} rows to {TABLE.relative_to(ROOT)}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dry-run", action="store_true", help="print the draw, write nothing")
    parser.add_argument("--append", type=int, metavar="COUNT",
                        help="add COUNT rows to the existing table")
    parser.add_argument("--seed", type=int, default=1, help="seed of an appended draw")
    args = parser.parse_args()
    if args.append:
        append(args.append, args.seed, args.dry_run)
        return
    if TABLE.exists() and not args.dry_run:
        sys.exit(f"{TABLE.relative_to(ROOT)} exists; the draw runs once and later draws only add rows")

    pool, sizes = listing_pool()
    wanted = quotas(sizes)

    # One shuffle over every candidate, read in order until each unit's quota is filled
    drawn = shuffled(pool, RANDOM)
    rows = []
    for key in drawn:
        unit, kind, code, faults = pool[key]
        if wanted[(unit, kind)] == 0:
            continue
        wanted[(unit, kind)] -= 1
        name, new = faults[len(rows) % len(faults)]
        path, number = key.split(":")
        rows.append((unit, kind, path, number, name, code.strip(), new.strip()))
    rows.sort(key=lambda row: (UNITS.index(row[0]), row[2], int(row[3])))

    commit = head_commit()
    lines = [
        "# Deliberate test bugs: each row is applied to a copy of rtl/ under build/mutants/, never to the product.",
        "# Columns are tab-separated. The test is a suite and test (tb TEST SEED, unit/book TEST, unit/syst TEST).",
        f"# Drawn at commit {commit}, whose files the line numbers refer to.",
        "\t".join(["id", "unit", "class", "file", "line", "operator", "old", "new", "test", "waiver"]),
    ]
    for index, (unit, kind, path, number, name, old, new) in enumerate(rows, 1):
        lines.append("\t".join([f"m{index:02d}", unit, kind, path, number, name, old, new,
                                DEFAULT_TEST[unit], "-"]))
    text = "\n".join(lines) + "\n"
    if args.dry_run:
        print(text, end="")
    else:
        TABLE.write_text(text)
        print(f"wrote {len(rows)} rows to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()

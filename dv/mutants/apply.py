#!/usr/bin/env python3
# =============================================================================
# apply.py : find a mutant row's line and write the mutated copy
# =============================================================================

import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"


def row(ident):
    for line in TABLE.read_text().splitlines():
        fields = line.split("\t")
        if fields[0] == ident:
            if len(fields) != 8:
                sys.exit(f"apply: row {ident} has {len(fields)} fields, not 8")
            return fields
    sys.exit(f"apply: no row {ident} in {TABLE.relative_to(ROOT)}")


def matches(path, old):
    lines = path.read_text().splitlines(keepends=True)
    return [n for n, text in enumerate(lines, 1) if text.rstrip("\r\n").strip() == old.strip()]


def locate(file, number, old):
    """Where the old text is now, as (path, line), or the reason it is not."""
    path = ROOT / file
    if path.is_file():
        lines = path.read_text().splitlines()
        if 0 < number <= len(lines) and lines[number - 1] == old:
            return path, number, None
        found = matches(path, old)
        if len(found) == 1:
            return path, found[0], None
        if len(found) > 1:
            return None, None, f"ambiguous: old text on {len(found)} lines of {file}"

    # The file may have been split or renamed within its folder
    folder = path.parent
    found = []
    if folder.is_dir():
        for other in sorted(folder.glob("*.sv")):
            found += [(other, n) for n in matches(other, old)]
    if len(found) == 1:
        return found[0][0], found[0][1], None
    if len(found) > 1:
        places = ", ".join(f"{p.relative_to(ROOT)}:{n}" for p, n in found)
        return None, None, f"ambiguous: old text at {places}"
    return None, None, f"gone: old text is nowhere in {folder.relative_to(ROOT)}"


def main():
    if len(sys.argv) not in (2, 3):
        sys.exit("usage: apply.py ID [COPY_ROOT]")
    ident, file, number, old, new = row(sys.argv[1])[:5]
    path, line, reason = locate(file, int(number), old)
    if reason:
        print(reason)
        sys.exit(2 if reason.startswith("gone") else 3)

    relative = path.relative_to(ROOT)
    if len(sys.argv) == 3:
        target = Path(sys.argv[2]) / relative
        lines = target.read_text().splitlines(keepends=True)
        text = lines[line - 1]
        # Keep the line's present indentation if it has moved
        indent = text[: len(text) - len(text.lstrip())]
        ending = text[len(text.rstrip("\r\n")) :]
        lines[line - 1] = indent + new.strip() + ending
        target.write_text("".join(lines))
    print(f"{relative}:{line}")


if __name__ == "__main__":
    main()

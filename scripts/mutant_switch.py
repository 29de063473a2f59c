#!/usr/bin/env python3
"""Copy the RTL to OUT/rtl with every system and unit mutant of the tables behind its own plusarg.

Usage: scripts/mutant_switch.py OUT TABLE...
"""

import re
import shutil
import sys
from pathlib import Path

LITERAL = re.compile(r"^(\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ]+|'[01xXzZ]|\d+)$")
CONDITION = re.compile(r"^((?:end )?(?:else )?if) \((.*)\) begin$")
CONTINUOUS = re.compile(r"^assign (.+?) = (.+);$")
PROCEDURAL = re.compile(r"^([A-Za-z_][\w.\[\]:+\-' ]*?) (<=|=) (.+);$")
WORD = re.compile(r"[\w']")
PORT = re.compile(r"^\.(\w+)\s*\((.+)\)(,?)$")


def trimmed(text):
    text = re.sub(r"\s*//.*$", "", text)
    return text.strip()


def flag(row_id):
    return f"pls_mutant_pkg::on_{row_id}"


def switch_condition(old, variants):
    match = CONDITION.match(old)
    if not match:
        return None
    prefix, old_cond = match.groups()
    terms = []
    for row_id, new in variants:
        new_match = CONDITION.match(new)
        if not new_match or new_match.group(1) != prefix:
            return None
        terms.append(f"({flag(row_id)} && ({new_match.group(2)}))")
    none_on = " && ".join(f"!{flag(row_id)}" for row_id, _ in variants)
    terms.append(f"({none_on} && ({old_cond}))")
    return f"{prefix} ({' || '.join(terms)}) begin"


def switch_continuous(old, variants):
    match = CONTINUOUS.match(old)
    if not match:
        return None
    target, old_value = match.groups()
    value = f"({old_value})"
    for row_id, new in reversed(variants):
        new_match = CONTINUOUS.match(new)
        if not new_match or new_match.group(1) != target:
            return None
        value = f"{flag(row_id)} ? ({new_match.group(2)}) : {value}"
    return f"assign {target} = {value};"


def switch_procedural(old, variants):
    match = PROCEDURAL.match(old)
    if not match or old.startswith(("assign ", "if ", "else ", "end ")):
        return None
    statement = old
    for row_id, new in reversed(variants):
        new_match = PROCEDURAL.match(new)
        if not new_match or new_match.group(1, 2) != match.group(1, 2):
            return None
        statement = f"if ({flag(row_id)}) {new} else {statement}"
    return f"begin {statement} end"


def switch_literal(old, variants):
    # The old and new text differ in one literal, which is widened to its whole token.
    pieces = []
    for row_id, new in variants:
        start = 0
        while start < min(len(old), len(new)) and old[start] == new[start]:
            start += 1
        old_end, new_end = len(old), len(new)
        while old_end > start and new_end > start and old[old_end - 1] == new[new_end - 1]:
            old_end -= 1
            new_end -= 1
        while start > 0 and WORD.match(old[start - 1]):
            start -= 1
        while old_end < len(old) and WORD.match(old[old_end]):
            old_end += 1
        while new_end < len(new) and WORD.match(new[new_end]):
            new_end += 1
        if old[:start] != new[:start] or old[old_end:] != new[new_end:]:
            return None
        if not LITERAL.match(old[start:old_end]) or not LITERAL.match(new[start:new_end]):
            return None
        pieces.append((start, old_end, row_id, new[start:new_end]))
    if len({(start, end) for start, end, _, _ in pieces}) != 1:
        return None
    start, end = pieces[0][:2]
    value = old[start:end]
    for _, _, row_id, literal in reversed(pieces):
        value = f"({flag(row_id)} ? {literal} : {value})"
    return old[:start] + value + old[end:]


def switch_port(old, variants):
    # A named port connection on a line of its own
    match = PORT.match(old)
    if not match:
        return None
    port, old_value, comma = match.groups()
    value = f"({old_value})"
    for row_id, new in reversed(variants):
        new_match = PORT.match(new)
        if not new_match or new_match.group(1, 3) != (port, comma):
            return None
        value = f"{flag(row_id)} ? ({new_match.group(2)}) : {value}"
    return f".{port}({value}){comma}"


FORMS = (switch_condition, switch_continuous, switch_procedural, switch_literal, switch_port)


def switch_assign(first, last, body, number, variants):
    # A continuous assignment over several lines selects the changed expression
    # on its first line and closes the old one on its last line.
    match = CONTINUOUS.match(" ".join(body))
    head = re.match(r"^assign (.+?) = (.+)$", body[0])
    if not match or not head or head.group(1) != match.group(1):
        return None
    target = match.group(1)
    prefix = ""
    for row_id, new in variants:
        changed = list(body)
        changed[number - 1 - first] = new
        new_match = CONTINUOUS.match(" ".join(changed))
        if not new_match or new_match.group(1) != target:
            return None
        prefix += f"{flag(row_id)} ? ({new_match.group(2)}) : "
    edits = {first: f"assign {target} = {prefix}({head.group(2)}"}
    end = edits.get(last, body[-1])
    edits[last] = f"{end[:-1]});"
    return edits


def switch_statement(lines, number, old, variants):
    # A procedural assignment over several lines is written out again, with the
    # row's line replaced, ahead of the old one. Line numbers stay the same.
    first = number - 1
    while first > 0 and not re.search(r"(;|\bbegin|\bend|\belse)$", trimmed(lines[first - 1])):
        first -= 1
    while first < number - 1 and not trimmed(lines[first]):
        first += 1
    last = number - 1
    while last < len(lines) and not trimmed(lines[last]).endswith(";"):
        last += 1
    if last == len(lines):
        return None
    body = [trimmed(text) for text in lines[first : last + 1]]
    if body[0].startswith("assign "):
        return switch_assign(first, last, body, number, variants)
    if not PROCEDURAL.match(" ".join(body)) or body[0].startswith(("assign ", "if ", "else ", "end ")):
        return None
    prefix = ""
    for row_id, new in variants:
        changed = list(body)
        changed[number - 1 - first] = new
        prefix += f"if ({flag(row_id)}) {' '.join(changed)} else "
    edits = {first: f"begin {prefix}{lines[first].strip()}"}
    end = edits.get(last, lines[last].rstrip("\n").strip())
    end = re.sub(r"\s*//.*$", "", end)
    edits[last] = f"{end} end"
    return edits


def main():
    out = Path(sys.argv[1])
    rows = []
    for table in sys.argv[2:]:
        for text in Path(table).read_text().splitlines():
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.split("\t")
            if len(fields) != 9 or not fields[8].startswith(("system:", "unit:")):
                continue
            rows.append(fields)

    rtl = out / "rtl"
    if rtl.exists():
        shutil.rmtree(rtl)
    shutil.copytree("rtl", rtl)

    # Group the rows by line, so that two rows on one line share one switch
    verdict = {}
    by_line = {}
    for row_id, _, file, line, _, _, old, new, _ in rows:
        path = rtl / Path(file).name
        lines = path.read_text().splitlines(keepends=True) if path.exists() else []
        number = int(line)
        if number < 1 or number > len(lines) or trimmed(lines[number - 1]) != old:
            verdict[row_id] = f"{row_id} gone line {line} of {file} no longer reads '{old}'"
            continue
        by_line.setdefault((path, number), (old, []))[1].append((row_id, new))

    switched = []
    edited = set()
    for (path, number), (old, variants) in sorted(by_line.items()):
        text = None
        for form in FORMS:
            text = form(old, variants)
            if text is not None:
                break
        lines = path.read_text().splitlines(keepends=True)
        edits = {number - 1: text} if text is not None else switch_statement(lines, number, old, variants)
        if edits is not None and any((path, index) in edited for index in edits):
            edits = None
        if edits is None:
            for row_id, _ in variants:
                verdict[row_id] = f"{row_id} unswitched no switch for the statement at line {number} of {path.name}"
            continue
        for index, text in edits.items():
            edited.add((path, index))
            indent = re.match(r"\s*", lines[index]).group(0)
            lines[index] = f"{indent}{text}\n"
        path.write_text("".join(lines))
        for row_id, _ in variants:
            verdict[row_id] = f"{row_id} switched"
            switched.append(row_id)

    # One flag per switched row, set once from the plusarg at time zero
    package = ["package pls_mutant_pkg;", ""]
    package += [
        "  function automatic bit chosen(string id);",
        "    string value;",
        '    return $value$plusargs("mutant=%s", value) != 0 && value == id;',
        "  endfunction",
        "",
    ]
    package += [f'  bit on_{row_id} = chosen("{row_id}");' for row_id in sorted(switched)]
    package += ["", "endpackage"]
    (rtl / "pls_mutant_pkg.sv").write_text("\n".join(package) + "\n")
    file_list = rtl / "pls.f"
    file_list.write_text("pls_mutant_pkg.sv\n" + file_list.read_text())

    (out / "rows.txt").write_text("".join(verdict[fields[0]] + "\n" for fields in rows))


if __name__ == "__main__":
    main()

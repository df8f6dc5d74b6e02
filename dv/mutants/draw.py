#!/usr/bin/env python3
"""Draw RTL lines with shuf and add one-line faults to the mutant table."""

import argparse
import random
import re
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from mutants_table import TableError, read_table, write_table  # noqa: E402
from run_tests import ListError, parse_list  # noqa: E402

UNITS = ["adc_if", "agc", "ffe", "adapt", "levels", "mlse", "dfe_la", "cdr", "demap", "mon",
         "seq", "regs", "rst_sync", "csa", "ram"]
NOT_UNITS = {"nrx_pkg.sv", "nrx_top.sv", "nrx_top_lr.sv", "nrx_top_ll.sv"}

# Fixed operator list, in the order used for every draw
OPERATORS = ["invert_if", "drop_not", "eq_ne", "compare", "add_sub", "and_or", "flip_const",
             "drop_reset"]

# A line is control logic when it sits in a reset branch or names one of these
CONTROL_WORD = re.compile(
    r"(rst|reset|valid|enable|_en$|^en_|_en_|sel|select|state|fsm|count|cnt|ready|req|ack|"
    r"start|done|swap|write|lock|own|mode|bank|ptr|addr|wrap|slip|irq|event|strobe|busy|"
    r"pending|first|last|hold|freeze|search|dwell|fail|timer|psel|penable|pwrite|pready)",
    re.IGNORECASE)

TOKEN = re.compile(r"""
    (?P<string>"(?:\\.|[^"\\])*")
  | (?P<sized>\d*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-F_xXzZ?]+)
  | (?P<unbased>'[01xXzZ](?![\w']))
  | (?P<number>\d[\d_]*(?:\.\d+)?)
  | (?P<ident>[$`]?[A-Za-z_][\w$]*)
  | (?P<op><<<|>>>|===|!==|==\?|!=\?|==|!=|<=|>=|&&|\|\||<<|>>|->|\+:|-:|::|\+\+|--|\+=|-=|[-+*/%<>=!~&|^?:;,.#@(){}\[\]])
  | (?P<space>\s+)
  | (?P<other>.)
""", re.VERBOSE)

SKIP_START = re.compile(
    r"^(module|endmodule|input|output|inout|logic|wire|reg|bit|int|integer|byte|shortint|longint|"
    r"localparam|parameter|typedef|import|export|genvar|generate|endgenerate|for|foreach|while|"
    r"function|endfunction|task|endtask|return|case|casez|casex|unique|priority|endcase|"
    r"default|always_ff|always_comb|always_latch|always|initial|final|begin|end|else\s+begin|"
    r"`|\.|#|\)|\(|[A-Za-z_]\w*\s+[a-z_]\w*\s*\(|[A-Za-z_]\w*\s*#)")
ASSERTION = re.compile(r"\b(assert|assume|cover|restrict|property|sequence|\$error|\$fatal|"
                       r"\$warning|\$info|\$display)\b")
RESET_IF = re.compile(r"\bif\s*\(\s*[!~]\s*\w*(rst|reset)\w*\s*\)")


def tokens(text):
    return [(match.lastgroup, match.group(), match.start(), match.end())
            for match in TOKEN.finditer(text) if match.lastgroup != "space"]


def strip_comment(text):
    position = text.find("//")
    return text if position < 0 else text[:position]


def is_parameter_like(name):
    return name[0].isupper() or name.startswith(("$", "`", "nrx_")) or name in ("CFG",)


def replace(text, start, end, new):
    return text[:start] + new + text[end:]


def mutations(code, in_reset):
    """All faults that each operator can plant in one line of code."""
    found = {operator: [] for operator in OPERATORS}
    toks = tokens(code)
    paren = bracket = 0
    assigned = False
    previous = None
    for index, (kind, text, start, end) in enumerate(toks):
        operand_before = previous is not None and (
            previous[0] in ("ident", "number", "sized", "unbased") or previous[1] in (")", "]"))
        if text == "(":
            paren += 1
        elif text == ")":
            paren -= 1
        elif text in ("[", "{"):
            bracket += 1
        elif text in ("]", "}"):
            bracket -= 1
        outside = bracket == 0
        if kind == "op" and outside:
            if text == "<=" and paren == 0 and not assigned:
                assigned = True
            elif text == "=" and paren == 0:
                assigned = True
            elif text in ("==", "!="):
                found["eq_ne"].append(replace(code, start, end, "!=" if text == "==" else "=="))
            elif text in ("<", "<=", ">", ">=") and (paren > 0 or assigned):
                swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[text]
                found["compare"].append(replace(code, start, end, swap))
            elif text in ("+", "-") and operand_before:
                found["add_sub"].append(replace(code, start, end, "-" if text == "+" else "+"))
            elif text in ("&&", "||"):
                found["and_or"].append(replace(code, start, end, "||" if text == "&&" else "&&"))
            elif text in ("&", "|") and operand_before:
                found["and_or"].append(replace(code, start, end, "|" if text == "&" else "&"))
            elif text in ("!", "~") and index + 1 < len(toks) and toks[index + 1][0] == "ident" \
                    and not operand_before:
                found["drop_not"].append(replace(code, start, end, ""))
        if kind == "sized" and outside:
            match = re.match(r"(\d*\s*'[sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)$", text)
            if match:
                prefix, base, digits = match.groups()
                digits = digits.replace("_", "")
                radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
                value = int(digits, radix) ^ 1
                spelled = {2: "b", 8: "o", 10: "d", 16: "x"}[radix]
                new = prefix + base + format(value, spelled).zfill(len(digits))
                found["flip_const"].append(replace(code, start, end, new))
        if kind == "unbased" and text in ("'0", "'1") and outside:
            found["flip_const"].append(replace(code, start, end, "'1" if text == "'0" else "'0"))
        previous = (kind, text)

    # Condition of an if
    match = re.search(r"\bif\s*\(", code)
    if match:
        depth = 0
        for position in range(match.end() - 1, len(code)):
            if code[position] == "(":
                depth += 1
            elif code[position] == ")":
                depth -= 1
                if depth == 0:
                    condition = code[match.end():position]
                    found["invert_if"].append(
                        code[:match.end()] + "!(" + condition + ")" + code[position:])
                    break

    # Whole assignment of a reset branch
    if in_reset and re.match(r"^\s*[A-Za-z_][\w.\[\]]*\s*<=[^;]*;\s*$", code):
        found["drop_reset"].append(re.match(r"^(\s*)", code).group(1) + ";")
    return found


def unit_of(path):
    stem = path.stem[len("nrx_"):]
    for unit in sorted(UNITS, key=len, reverse=True):
        if stem == unit or stem.startswith(unit + "_"):
            return unit
    return stem


def candidates(rtl, root):
    """Lines of the unit files that hold logic an operator can change."""
    found = []
    for path in sorted(rtl.glob("nrx_*.sv")):
        if path.name in NOT_UNITS:
            continue
        relative = path.relative_to(root).as_posix()
        in_comment = False
        conditional = 0
        in_assertion = False
        in_reset = False
        reset_level = None
        reset_next = False
        depth = 0
        for number, raw in enumerate(path.read_text().splitlines(), 1):
            line = raw
            if in_comment:
                if "*/" not in line:
                    continue
                line = line[line.index("*/") + 2:]
                in_comment = False
            while "/*" in line:
                head, _, tail = line.partition("/*")
                if "*/" in tail:
                    line = head + tail[tail.index("*/") + 2:]
                else:
                    line = head
                    in_comment = True
            code = strip_comment(line).rstrip()
            stripped = code.strip()

            # Conditional text and assertions stay out
            if re.match(r"`(ifdef|ifndef)\b", stripped):
                conditional += 1
                continue
            if re.match(r"`endif\b", stripped):
                conditional = max(0, conditional - 1)
                continue
            if conditional or not stripped:
                continue
            if ASSERTION.search(stripped) or in_assertion:
                in_assertion = not stripped.endswith(";") and not stripped.startswith("end")
                continue

            # Reset branches
            line_reset = in_reset or reset_next
            reset_next = False
            reset_if = RESET_IF.search(stripped)
            if reset_if and not re.search(r"\bbegin\b", stripped):
                reset_next = not stripped.endswith(";")
                line_reset = stripped.endswith(";")
            for word in re.finditer(r"\b(begin|end)\b", stripped):
                if word.group() == "begin":
                    depth += 1
                    if reset_if and word.start() > reset_if.start() and reset_level is None:
                        reset_level = depth
                        in_reset = True
                else:
                    depth -= 1
                    if in_reset and depth < reset_level:
                        in_reset = False
                        reset_level = None

            if SKIP_START.match(stripped) and not stripped.startswith(("if", "else if")):
                continue
            names = [text for kind, text, _, _ in tokens(stripped) if kind == "ident"]
            keywords = {"if", "else", "begin", "end", "assign", "case", "inside"}
            signals = [name for name in names if name not in keywords]
            if not signals or all(is_parameter_like(name) for name in signals):
                continue
            faults = mutations(code, line_reset)
            if not any(faults.values()):
                continue
            control = line_reset or any(CONTROL_WORD.search(name) for name in signals)
            found.append({"file": relative, "line": number, "unit": unit_of(path),
                          "class": "control" if control else "data", "code": code,
                          "faults": faults})
    return found


def shuf(items, count, random_source):
    if count <= 0 or not items:
        return []
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={random_source}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.split()


def default_test(unit, tests):
    for test in tests:
        if test.name.startswith(unit + "_"):
            return test.name
    return ""


def main():
    here = Path(__file__).resolve().parent
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=Path, default=Path.cwd())
    parser.add_argument("--table", type=Path, default=here / "mutants.csv")
    parser.add_argument("--random-source", type=Path, default=here / "random_source.bin")
    parser.add_argument("--list", type=Path, default=here.parent / "tests.list")
    parser.add_argument("--target", type=int, default=30, help="rows wanted in the table")
    parser.add_argument("--test", action="append", default=[], metavar="UNIT=TEST",
                        help="test that must catch the faults of a unit")
    parser.add_argument("--unit", action="append", default=[],
                        help="draw only from the files of this unit (repeatable)")
    parser.add_argument("--dry-run", action="store_true")
    args = parser.parse_args()

    root = args.root.resolve()
    try:
        rows = read_table(args.table)
        tests = parse_list(args.list) if args.list.exists() else []
    except (TableError, ListError) as error:
        print(f"error: {error}")
        return 1
    chosen_tests = dict(item.split("=", 1) for item in args.test)

    # Lines already in the table are never drawn again
    taken = {(row["file"], row["old"]) for row in rows}
    pool = [item for item in candidates(root / "rtl", root)
            if (item["file"], item["code"].strip()) not in taken
            and (not args.unit or item["unit"] in args.unit)]
    by_key = {f"{item['file']}:{item['line']}": item for item in pool}

    added = []
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    for klass in ("control", "data"):
        have = sum(1 for row in rows if row["class"] == klass)
        want = args.target // 2 - have
        keys = [key for key, item in by_key.items() if item["class"] == klass]
        picked = shuf(keys, want, args.random_source)
        if want > len(picked):
            print(f"warning: only {len(picked)} {klass} lines for {want} wanted rows")
        for key in picked:
            item = by_key[key]
            chooser = random.Random(f"{item['file']}:{item['code'].strip()}")
            operator = chooser.choice([name for name in OPERATORS if item["faults"][name]])
            new = chooser.choice(item["faults"][operator])
            test = chosen_tests.get(item["unit"], default_test(item["unit"], tests))
            added.append({"id": str(next_id), "unit": item["unit"], "file": item["file"],
                          "line": str(item["line"]), "class": klass, "operator": operator,
                          "old": item["code"].strip(), "new": new.strip(), "test": test,
                          "in_ci": "0", "waiver": ""})
            next_id += 1

    for row in added:
        print(f"{row['id']:>3} {row['class']:7} {row['file']}:{row['line']} {row['operator']}: "
              f"{row['old']}  ->  {row['new']}  [{row['test'] or 'no test yet'}]")
    print(f"{len(pool)} candidate lines, {len(added)} rows drawn")
    if not args.dry_run:
        write_table(args.table, rows + added)
    return 0


if __name__ == "__main__":
    sys.exit(main())

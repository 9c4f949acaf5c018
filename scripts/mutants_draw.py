#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys

TABLE = "dv/mutants/table.tsv"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "waiver"]

# Unit of each RTL file and the test named for its faults: the unit's own testbench where it
# has one, else the top-level test that exercises the file.
UNITS = {
    "cml_req_in": ("req_in", "unit cml_req_in_tb 1"),
    "cml_req_issue": ("req_in", "unit cml_req_in_tb 1"),
    "cml_req_wdb": ("req_in", "unit cml_req_in_tb 1"),
    "cml_tag_pipe": ("tag_pipe", "unit cml_tag_pipe_tb 1"),
    "cml_tag_lanes": ("tag_pipe", "unit cml_tag_pipe_tb 1"),
    "cml_repl": ("repl", "unit cml_tag_pipe_tb 1"),
    "cml_repl_search": ("repl", "unit cml_tag_pipe_tb 1"),
    "cml_bank_hash": ("repl", "unit cml_tag_pipe_tb 1"),
    "cml_mshr": ("mshr", "unit cml_mshr_tb 1"),
    "cml_data": ("data", "unit cml_data_tb 1"),
    "cml_data_beat_dec": ("data", "unit cml_data_tb 1"),
    "cml_data_beat_enc": ("data", "unit cml_data_tb 1"),
    "cml_data_opq": ("data", "unit cml_data_tb 1"),
    "cml_data_early": ("data", "unit cml_data_tb 1"),
    "cml_wbq": ("wbq", "unit cml_wbq_tb 1"),
    "cml_blp": ("blp", "unit cml_blp_tb 1"),
    "cml_blp_sweep": ("blp", "unit cml_blp_tb 1"),
    "cml_csr": ("csr", "top layout apb_registers 1"),
    "cml_csr_bank": ("csr", "top layout apb_registers 1"),
    "cml_csr_maint": ("csr", "top layout random_maintenance 1"),
    "cml_mc_host": ("host", "unit cml_mc_host_tb 1"),
    "cml_mc_rdq": ("rdq", "unit cml_mc_rdq_tb 1"),
    "cml_mc_wrq": ("wrq", "unit cml_mc_wrq_tb 1"),
    "cml_mc_wrq_buf": ("wrq", "unit cml_mc_wrq_tb 1"),
    "cml_mc_wrq_pick": ("wrq", "unit cml_mc_wrq_tb 1"),
    "cml_mc_sched": ("sched", "unit cml_mc_sched_tb 1"),
    "cml_mc_sched_timing": ("sched", "unit cml_mc_sched_tb 1"),
    "cml_mc_sched_refresh": ("sched", "unit cml_mc_sched_tb 1"),
    "cml_mc_sched_rfm": ("sched", "unit cml_mc_sched_tb 1"),
    "cml_mc_dfi": ("dfi", "unit cml_mc_dfi_tb 1"),
    "cml_mc_dfi_window": ("dfi", "unit cml_mc_dfi_tb 1"),
    "cml_mc_ecc": ("ecc", "unit cml_mc_ecc_tb 1"),
    "cml_mc_csr": ("csr", "unit cml_mc_csr_tb 1"),
    "cml_mc_csr_log": ("csr", "unit cml_mc_csr_tb 1"),
    "cml_mc_scrub": ("scrub", "unit cml_mc_scrub_tb 1"),
    "cml_mc_clear_merge": ("top", "mc random_mixed 1"),
    "cml_mc": ("top", "mc random_mixed 1"),
}

# Fault operators, tried in this order on the line's logic until one applies. Each finds its
# first match; group 1 (where present) is the text that is replaced.
OPERATORS = [
    ("eq_to_ne", r"(==)", "!="),
    ("ne_to_eq", r"(!=)", "=="),
    ("and_to_or", r"(&&)", "||"),
    ("or_to_and", r"(\|\|)", "&&"),
    ("drop_not", r"(!)(?!=)", ""),
    ("add_to_sub", r"(?<=[a-z)\]}]) (\+) ", "-"),
    ("sub_to_add", r"(?<=[a-z)\]}]) (-) ", "+"),
    ("lt_to_le", r"(?<![<-])(<)(?![<=])", "<="),
    ("le_to_lt", r"(<=)", "<"),
    ("ge_to_gt", r"(>=)", ">"),
    ("gt_to_ge", r"(?<![->])(>)(?![>=])", ">="),
    ("one_to_zero", r"(?<![\w'])(1'b1)", "1'b0"),
    ("zero_to_one", r"(?<![\w'])(1'b0)", "1'b1"),
    ("fill_one_to_zero", r"(?<![\w'])('1)", "'0"),
    ("fill_zero_to_one", r"(?<![\w'])('0)", "'1"),
    ("bitor_to_and", r"(?<!\|)(\|)(?![|=-])", "&"),
    ("bitand_to_or", r"(?<!&)(&)(?!&)", "|"),
    ("xor_to_and", r"(\^)", "&"),
    ("drop_invert", r"(~)", ""),
]

CONTROL_NAME = re.compile(
    r"valid|ready|state|hold|credit|ptr|pointer|count|full|empty|busy|pop|push|fire|accept|"
    r"grant|pending|done|stall|free|release|retire|issue|claim|start|phase|init|head|tail|"
    r"sel|enable|last|wait|block|load|move|search|hit|match|resv|pin|drain|step|walk|retry|"
    r"fail|slot|lock|kind|used|odd|go\b|_en\b")
DECISION = re.compile(r"&&|\|\||==|!=|!|<|>")
DECLARATION = re.compile(
    r"^(localparam|parameter|typedef|logic|wire|reg|bit|int|integer|genvar|input|output|inout|"
    r"import|module|endmodule|function|endfunction|task|endtask|struct|enum|always\w*|initial|"
    r"begin|end\w*|case|unique|priority|default\s*:\s*begin|`)\b")
TYPED_DECLARATION = re.compile(r"^\w+(\s*\[[^]]*\])*\s+\w+(\s*\[[^]]*\])*\s*[,;]$")


def matching_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return index
    return -1


def assignment_rhs(text):
    """Offset just past the first assignment operator at bracket depth 0, or -1."""
    depth = 0
    for index, char in enumerate(text):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=" and text[index - 1:index] not in ("=", "!", ">", "<") \
                and text[index + 1:index + 2] != "=":
            return index + 1
        elif depth == 0 and text.startswith("<=", index):
            return index + 2
    return -1


def logic_spans(code):
    """Spans of a statement line that hold logic: an if condition and an assignment's right side.
    Also returns the left-hand side (for the control test) and whether the statement ends here."""
    spans, lhs, offset = [], "", 0
    prefix = re.match(r"\s*(end\s+)?(else\s+)?", code)
    offset = prefix.end()
    if code.startswith("for", offset):
        close = matching_paren(code, code.index("(", offset))
        offset = close + 1
    if re.match(r"if\s*\(", code[offset:]):
        open_at = code.index("(", offset)
        close = matching_paren(code, open_at)
        if close < 0:
            return [(open_at, len(code))], "if", False
        spans.append((open_at, close + 1))
        lhs, offset = "if", close + 1
    rest = code[offset:]
    label = re.match(r"\s*[\w'{}, ]+:(?!:)\s*", rest)
    if label and "=" not in label.group(0) and "?" not in rest[:label.end()]:
        lhs = lhs or "case"
        offset += label.end()
        rest = code[offset:]
    rest_offset = offset + (len(rest) - len(rest.lstrip()))
    rest = rest.strip()
    if rest.startswith("assign "):
        rest_offset += len("assign ")
        rest = rest[len("assign "):]
    rhs = assignment_rhs(rest)
    if rhs >= 0:
        lhs = lhs or rest[:rhs]
        spans.append((rest_offset + rhs, len(code)))
        return spans, lhs, ";" in rest[rhs:]
    return spans, lhs, True


def candidates(path):
    """(line number, text, class, operator, new text) for every line that can take a fault."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    found, skip_depth, port_list, continuing = [], 0, False, None
    for number, raw in enumerate(lines, 1):
        code = raw.split("//", 1)[0].rstrip()
        stripped = code.strip()

        # Assertion blocks
        if skip_depth:
            if re.match(r"`(ifdef|ifndef)\b", stripped):
                skip_depth += 1
            elif stripped.startswith("`endif"):
                skip_depth -= 1
            continue
        if stripped.startswith("`ifndef SYNTHESIS"):
            skip_depth = 1
            continue

        # Port lists, parameter lists and instance connections
        if re.match(r"(module\b|\w+\s+(#\s*\(|u_\w+\s*\())", stripped) or stripped == "#(":
            port_list = True
        if port_list:
            if stripped.startswith(");"):
                port_list = False
            continue
        if not stripped or stripped.startswith(".") or DECLARATION.match(stripped) \
                or TYPED_DECLARATION.match(stripped):
            continuing = None
            continue

        if continuing is not None:
            spans, lhs = [(len(code) - len(code.lstrip()), len(code))], continuing
            ends = stripped.endswith(";") or stripped.endswith("begin")
        else:
            spans, lhs, ends = logic_spans(code)
        continuing = None if ends else lhs
        if not spans or re.match(r"\s*unused", lhs):
            continue

        for name, pattern, replacement in OPERATORS:
            hit = None
            for begin, end in spans:
                hit = re.compile(pattern).search(code, begin, end)
                if hit:
                    break
            if hit:
                new = raw[:hit.start(1)] + replacement + raw[hit.end(1):]
                kind = "control" if lhs == "if" or CONTROL_NAME.search(lhs) \
                    or DECISION.search(code[spans[-1][0]:]) else "data"
                found.append((number, raw.strip(), kind, name, new.strip()))
                break
    return found


def added_lines(path, since):
    """Line numbers of path, as it is now, that git diff shows as added since the commit since."""
    result = subprocess.run(["git", "diff", "--unified=0", "--no-color", since, "--", path],
                            capture_output=True, text=True, check=False)
    if result.returncode != 0:
        sys.exit(f"git diff {since} -- {path} failed: {result.stderr.strip()}")
    added = set()
    for line in result.stdout.splitlines():
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
        if hunk:
            start = int(hunk.group(1))
            added.update(range(start, start + int(hunk.group(2) or 1)))
    return added


def shuffled(items, seed):
    """Order items with shuf, fed by a keyed stream so the draw can be repeated."""
    with open("/dev/zero", "rb") as zeros:
        stream = subprocess.Popen(
            ["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}", "-nosalt", "-pbkdf2"],
            stdin=zeros, stdout=subprocess.PIPE, stderr=subprocess.DEVNULL)
    try:
        os.makedirs(os.path.join("build", "mutants"), exist_ok=True)
        source = os.path.join("build", "mutants", "random_source")
        with open(source, "wb") as handle:
            handle.write(stream.stdout.read(1 << 20))
    finally:
        stream.kill()
        stream.wait()
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults into the mutant table.")
    parser.add_argument("--add", action="store_true", help="append a further draw to the table")
    parser.add_argument("--control", type=int, default=15, help="control lines to draw")
    parser.add_argument("--data", type=int, default=15, help="data lines to draw")
    parser.add_argument("--since", default="", help="draw only lines added since this commit")
    parser.add_argument("--files", default="",
                        help="comma-separated RTL modules to draw from (default: all units)")
    options = parser.parse_args()

    modules = options.files.split(",") if options.files else list(UNITS)
    unknown = [module for module in modules if module not in UNITS]
    if unknown:
        sys.exit(f"not in the unit map: {', '.join(unknown)}")
    scope = ""
    if options.since:
        # Line numbers come from the files as they are, so rtl/ must match a commit
        if subprocess.run(["git", "status", "--porcelain", "--", "rtl"], capture_output=True,
                          text=True, check=True).stdout.strip():
            sys.exit("rtl/ has uncommitted changes")
        since, head = (subprocess.run(["git", "rev-parse", "--short", rev], capture_output=True,
                                      text=True, check=True).stdout.strip()
                       for rev in (options.since + "^{commit}", "HEAD"))
        scope = f", lines added from {since} to {head}"
    if options.files or options.since:
        scope += " in " + ", ".join(f"rtl/{module}.sv" for module in modules)

    rows, header, draw = [], [], 1
    if os.path.exists(TABLE):
        if not options.add:
            sys.exit(f"{TABLE} exists; rows are only added to it (--add)")
        with open(TABLE, encoding="utf-8") as handle:
            for line in handle:
                if line.startswith("#"):
                    header.append(line)
                    draw += line.startswith("# draw ")
                elif line.strip() and not line.startswith("id\t"):
                    rows.append(line.rstrip("\n").split("\t"))
    taken = {(row[2], row[3]) for row in rows} | {(row[2], row[6]) for row in rows}
    seed = f"canmore-llc mutants draw {draw}"

    pool = {"control": [], "data": []}
    for module in modules:
        unit, test = UNITS[module]
        path = f"rtl/{module}.sv"
        if not os.path.isfile(path):
            sys.exit(f"{path} not found")
        added = added_lines(path, options.since) if options.since else None
        for number, old, kind, operator, new in candidates(path):
            if "\t" in old:
                sys.exit(f"{path}:{number} holds a tab")
            if added is not None and number not in added:
                continue
            if (path, str(number)) not in taken and (path, old) not in taken:
                pool[kind].append("\t".join([unit, path, str(number), kind, operator, old, new,
                                             test]))

    # At most two lines of a class per unit per draw, so the faults spread over the units
    drawn = []
    for kind in ("control", "data"):
        wanted, per_unit = getattr(options, kind), {}
        for item in shuffled(sorted(pool[kind]), f"{seed} {kind}"):
            unit = item.split("\t")[0]
            if per_unit.get(unit, 0) < 2 and sum(per_unit.values()) < wanted:
                per_unit[unit] = per_unit.get(unit, 0) + 1
                drawn.append(item)
        if sum(per_unit.values()) < wanted:
            sys.exit(f"only {sum(per_unit.values())} {kind} lines could be drawn")

    next_id = 1 + max((int(row[0][1:]) for row in rows), default=0)
    with open(TABLE, "w", encoding="utf-8") as handle:
        if not header:
            header = [
                "# Deliberate test bugs. Each row is a one-line fault that is applied only to a copy\n",
                "# of rtl/ by scripts/mutants_run.py and run against the test named in its row.\n",
                "# Generated by scripts/mutants_draw.py. Rows leave only when they no longer build or\n",
                "# their line is gone, later draws only add rows, and a waiver column gives a reason.\n",
            ]
        header.append(f"# draw {draw}: seed '{seed}', {len(drawn)} rows{scope}\n")
        handle.writelines(header)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row) + "\n")
        for offset, item in enumerate(drawn):
            handle.write(f"M{next_id + offset:02d}\t{item}\t\n")
    print(f"{len(drawn)} rows drawn into {TABLE} ({len(pool['control'])} control and "
          f"{len(pool['data'])} data lines eligible)")


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# Mutant candidates, draw and apply

import argparse
import os
import re
import subprocess
import sys

RTL_GLOBS = ("rtl/slice/", "rtl/top/", "rtl/lib/")

# Unit group and test target of each RTL file, by module name
UNIT_RULES = [
    (r"kl_(stq|trk_stash)$", "sstash", "tb-stash-flows"),
    (r"kl_(ingress|pipe(_\w+)?|qos)$", "pipe", "test-pipe"),
    (r"kl_tag(_\w+)?$", "tag", "test-tag"),
    (r"kl_repl(_\w+)?$", "repl", "test-repl"),
    (r"kl_data(_mrg)?$", "data", "test-data"),
    (r"kl_atom$", "data", "test-atom"),
    (r"kl_trk_(at|opnd|ans)$", "atomic", "test-trk-atomic"),
    (r"kl_trk_mgnt$", "mbw", "formal-mbw-arb-grant"),
    (r"kl_mbw$", "mbw", "formal-mbw-lo"),
    (r"kl_trk(_\w+)?$", "trk", "test-trk"),
    (r"kl_snp$", "snp", "test-trk"),
    (r"kl_(evb|axim)$", "evb", "test-evb"),
    (r"kl_dout$", "dout", "test-fab-dout"),
    (r"kl_(fab(_\w+)?|hash)$", "fab", "test-fab"),
    (r"kl_regs$", "regs", "test-regs"),
    (r"kl_sregs$", "regs", "test-sregs"),
    (r"kl_lib_fifo$", "lib", "test-lib-fifo"),
    (r"kl_lib_(rr_arb|ffs)$", "lib", "test-lib-arb"),
    (r"kl_lib_secded_\w+$", "lib", "test-lib-secded"),
    (r"kl_lib_ram_\w+$", "lib", "test-lib-ram"),
    (r"kl_lib_reset_sync$", "lib", "test-lib-reset-sync"),
    (r"kl_stash(_\w+)?$", "stash", "test-stash"),
    (r"kl_mnt$", "mnt", "test-mnt"),
    (r"kl_(mnt_walk|aux_arb)$", "mnt", "tb-mnt-smoke"),
    (r"kl_scrub$", "mnt", "tb-scrub-smoke"),
    (r"kl_(slice|llc)$", "top", "tb-random"),
]

# Lines of the tracker group that carry the stash flows, with their group and test
STASH_FLOW_GROUPS = ("trk",)
STASH_FLOW_UNIT = ("sstash", "tb-stash-flows")
STASH_FLOW_NAME = re.compile(
    r"\b(\w*stash\w*|\w*sdat\w*|\w*_stc\w*|stc_\w+|\w*stq\w*|\w*mrg\w*|ACT_DEV_\w+|"
    r"dev_rd_hit|ss_step|SS_\w+)\b", re.IGNORECASE)

# Every group the draw must reach at least once
REQUIRED_GROUPS = ["pipe", "tag", "repl", "data", "trk", "snp", "evb", "dout", "fab", "regs", "lib"]
GROUP_CAP = 4

TABLE_HEADER = [
    "# Mutants of the Kithara-LLC RTL",
    "#",
    "# Every row is a deliberate test bug. run.sh applies one row at a time to a",
    "# copy of the tree under build/mutants/ and never to the RTL of the project.",
    "# A row names the line as drawn (file, line, old text), the planted fault",
    "# (new text), the test target that must catch it and the outcome.",
    "# Rows are only added by later draws. A row is removed only when it does not",
    "# build or its line is gone.",
    "#",
]

COLUMNS = ["id", "file", "line", "unit", "kind", "operator", "test", "outcome", "old", "new"]

CONTROL_NAME = re.compile(
    r"(valid|ready|state|_en\b|_en_|enable|cnt|count|ptr|credit|busy|grant|gnt|ack|full|empty|"
    r"done|sel|take|pop|push|_ok\b|_ok_|hit|free|open|match|stall|block|pend|lock|start|wake|retire|"
    r"_req\b|fire|avail|flag|err)",
    re.IGNORECASE)

DATA_NAME = re.compile(r"(idx|index|data|line|addr|set|way|tag|syn|ecc|word|flit|beat|trk|core|cls|rid)(_[a-z]?\d?[qp]?\d?)?$",
                       re.IGNORECASE)

SKIP_START = re.compile(
    r"^(module|endmodule|input|output|inout|parameter|localparam|integer|genvar|reg\b|"
    r"function|endfunction|generate|endgenerate|always|initial|for\b|begin\b|end\b\s*$|"
    r"endcase|else\s*(begin)?\s*$|end\s+else\s*(begin)?\s*$|`|\.|\)\s*(\w+\s*\()?\s*;?\s*$|#|task|endtask|default\s*:\s*(begin)?\s*$)")


def unit_of(path):
    name = os.path.splitext(os.path.basename(path))[0]
    for pattern, unit, test in UNIT_RULES:
        if re.match(pattern, name):
            return unit, test
    return None, None


def strip_comment(text):
    index = text.find("//")
    return text if index < 0 else text[:index]


# Mask bit selects and replication counts, which mutate into width errors
def eligible_mask(text):
    mask = [True] * len(text)
    depth = 0
    for i, ch in enumerate(text):
        if ch == "[":
            depth += 1
        if depth > 0:
            mask[i] = False
        if ch == "]" and depth > 0:
            depth -= 1
    for i, ch in enumerate(text):
        if ch != "{":
            continue
        j = i + 1
        while j < len(text) and text[j] not in "{},;":
            j += 1
        if j < len(text) and text[j] == "{":
            for k in range(i, j + 1):
                mask[k] = False
    return mask


def prev_code_char(text, pos):
    k = pos - 1
    while k >= 0 and text[k] == " ":
        k -= 1
    return text[k] if k >= 0 else ""


def is_operand_end(ch):
    return ch.isalnum() or ch in "_)]}'"


def find_first(text, mask, regex, check=None):
    for m in regex.finditer(text):
        if not mask[m.start()]:
            continue
        if check is not None and not check(text, m):
            continue
        return m
    return None


def binary_check(text, m):
    return is_operand_end(prev_code_char(text, m.start()))


RE_EQ = re.compile(r"(?<![=!<>])==(?!=)")
RE_NE = re.compile(r"!=(?!=)")
RE_LAND = re.compile(r"&&")
RE_LOR = re.compile(r"\|\|")
RE_REL = re.compile(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])")
RE_INC = re.compile(r"([+-])\s*(1'b1|1'd1|1)(?![\w'])")
RE_NOT = re.compile(r"~|!(?!=)")
RE_AND = re.compile(r"(?<![&~])&(?![&])")
RE_OR = re.compile(r"(?<![|~])\|(?![|])")
RE_XOR = re.compile(r"(?<![~])\^(?!~)")
RE_BIT = re.compile(r"1'b[01]")
RE_ARITH = re.compile(r"(?<![+\-])[+\-](?![+\-:])")

REL_SWAP = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}


def replace_span(text, start, end, new):
    return text[:start] + new + text[end:]


# Fixed operator list, tried in order until one applies
def op_eq(region, mask, kind):
    m = find_first(region, mask, RE_EQ)
    return None if m is None else replace_span(region, m.start(), m.end(), "!=")


def op_ne(region, mask, kind):
    m = find_first(region, mask, RE_NE)
    return None if m is None else replace_span(region, m.start(), m.end(), "==")


def op_land(region, mask, kind):
    m = find_first(region, mask, RE_LAND)
    return None if m is None else replace_span(region, m.start(), m.end(), "||")


def op_lor(region, mask, kind):
    m = find_first(region, mask, RE_LOR)
    return None if m is None else replace_span(region, m.start(), m.end(), "&&")


def op_rel(region, mask, kind):
    m = find_first(region, mask, RE_REL, binary_check)
    if m is None:
        return None
    return replace_span(region, m.start(), m.end(), REL_SWAP[m.group(1)])


def op_inc(region, mask, kind):
    m = find_first(region, mask, RE_INC, binary_check)
    if m is None:
        return None
    two = "2" if m.group(2) == "1" else "2'd2"
    return replace_span(region, m.start(), m.end(), m.group(1) + " " + two)


def op_not(region, mask, kind):
    m = find_first(region, mask, RE_NOT)
    return None if m is None else replace_span(region, m.start(), m.end(), "")


def op_and(region, mask, kind):
    m = find_first(region, mask, RE_AND, binary_check)
    return None if m is None else replace_span(region, m.start(), m.end(), "|")


def op_or(region, mask, kind):
    m = find_first(region, mask, RE_OR, binary_check)
    return None if m is None else replace_span(region, m.start(), m.end(), "&")


def op_xor(region, mask, kind):
    m = find_first(region, mask, RE_XOR, binary_check)
    return None if m is None else replace_span(region, m.start(), m.end(), "|")


def op_bit(region, mask, kind):
    m = find_first(region, mask, RE_BIT)
    if m is None:
        return None
    flip = "1'b0" if m.group(0) == "1'b1" else "1'b1"
    return replace_span(region, m.start(), m.end(), flip)


def op_arith(region, mask, kind):
    m = find_first(region, mask, RE_ARITH, binary_check)
    if m is None:
        return None
    return replace_span(region, m.start(), m.end(), "-" if m.group(0) == "+" else "+")


def op_if(region, mask, kind):
    if kind != "if":
        return None
    return "!(" + region + ")"


# Swap the arms of a top-level conditional operator
def op_ternary(region, mask, kind):
    depth = 0
    quest = -1
    nested = 0
    for i, ch in enumerate(region):
        if ch in "([{":
            depth += 1
        elif ch in ")]}":
            depth -= 1
        elif depth == 0 and ch == "?":
            if quest < 0:
                quest = i
            else:
                nested += 1
        elif depth == 0 and ch == ":" and quest >= 0:
            if nested:
                nested -= 1
                continue
            cond = region[:quest].rstrip()
            true_arm = region[quest + 1:i].strip()
            false_arm = region[i + 1:].strip()
            ending = ""
            if false_arm.endswith(";"):
                false_arm = false_arm[:-1].rstrip()
                ending = ";"
            if "?" in false_arm or not true_arm or not false_arm or not cond.strip():
                return None
            return cond + " ? " + false_arm + " : " + true_arm + ending
    return None


def op_invert(region, mask, kind):
    if kind != "stmt":
        return None
    return " ~(" + region.strip() + ")"


OPERATORS = [
    ("eq-to-ne", op_eq),
    ("ne-to-eq", op_ne),
    ("and-to-or", op_land),
    ("or-to-and", op_lor),
    ("relational", op_rel),
    ("step-1-to-2", op_inc),
    ("drop-not", op_not),
    ("bitand-to-bitor", op_and),
    ("bitor-to-bitand", op_or),
    ("xor-to-or", op_xor),
    ("flip-bit", op_bit),
    ("add-sub-swap", op_arith),
    ("negate-if", op_if),
    ("swap-arms", op_ternary),
    ("invert-rhs", op_invert),
]

RE_ASSIGN_STMT = re.compile(
    r"^(?P<head>\s*(assign\s+|wire\s+(signed\s+)?(\[[^\]]*\]\s*)?)?"
    r"[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*(<=|=)(?!=))(?P<rhs>.*?)(?P<tail>;\s*)$")
RE_IF = re.compile(r"^(?P<head>\s*(end\s+)?(else\s+)?if\s*\()(?P<cond>.*)(?P<tail>\)\s*(begin)?\s*)$")
RE_CASE = re.compile(r"^\s*(case|casez|casex)\b")
RE_LABEL = re.compile(r"^(?P<label>\s*([A-Za-z_]\w*|\d+'[bdh][0-9a-fA-F_]+)(\s*,\s*([A-Za-z_]\w*|\d+'[bdh][0-9a-fA-F_]+))*\s*:\s*)(?P<rest>.*)$")


def lhs_name(text):
    m = re.match(r"^\s*(assign\s+|wire\s+(signed\s+)?(\[[^\]]*\]\s*)?)?([A-Za-z_]\w*)", text)
    return m.group(4) if m else ""


# Names declared without a range, which are single-bit flags
def single_bit_names(lines):
    names = set()
    decl = re.compile(r"^\s*(input|output|inout)?\s*(wire|reg)\s+(signed\s+)?([A-Za-z_]\w*)\s*[;,=)]")
    port = re.compile(r"^\s*(input|output|inout)\s+(wire|reg)?\s*([A-Za-z_]\w*)\s*[;,)]?\s*$")
    for raw in lines:
        text = strip_comment(raw)
        m = decl.match(text)
        if m:
            names.add(m.group(4))
            continue
        m = port.match(text)
        if m:
            names.add(m.group(3))
    return names


def classify(lhs, region, is_if, flags=()):
    if is_if:
        return "control"
    if lhs in flags:
        return "control"
    if re.search(r"==|!=|&&|\|\||(?<![<>=!])(<|>)(?![<>])|>=|!(?!=)", region):
        return "control"
    if DATA_NAME.search(lhs):
        return "datapath"
    if CONTROL_NAME.search(lhs):
        return "control"
    return "datapath"


def mutate_region(region, kind):
    mask = eligible_mask(region)
    for name, func in OPERATORS:
        new_region = func(region, mask, kind)
        if new_region is not None and new_region != region:
            return name, new_region
    return None, None


# Lines of functions that only feed parameters, which are elaboration constants
def constant_function_lines(lines):
    spans = {}
    name = None
    for number, raw in enumerate(lines, start=1):
        text = strip_comment(raw).strip()
        m = re.match(r"^function\s+(automatic\s+)?(integer\s+|\[[^\]]*\]\s*)?(\w+)", text)
        if m:
            name = m.group(3)
            spans[name] = [number, number]
        elif name and text.startswith("endfunction"):
            spans[name][1] = number
            name = None
    constant = set()
    for raw in lines:
        text = strip_comment(raw).strip()
        if re.match(r"^(localparam|parameter)\b", text):
            constant.update(f for f in spans if re.search(r"\b" + f + r"\s*\(", text))
    # Functions called only from constant functions are constant too
    changed = True
    while changed:
        changed = False
        for f, (first, last) in spans.items():
            if f in constant:
                continue
            callers = [g for g, (a, b) in spans.items() if g != f and any(
                re.search(r"\b" + f + r"\s*\(", lines[k - 1]) for k in range(a, b + 1))]
            outside = any(re.search(r"\b" + f + r"\s*\(", strip_comment(lines[k]))
                          for k in range(len(lines))
                          if not any(a <= k + 1 <= b for a, b in spans.values()))
            if callers and all(g in constant for g in callers) and not outside:
                constant.add(f)
                changed = True
    skip = set()
    for f in constant:
        skip.update(range(spans[f][0], spans[f][1] + 1))
    return skip


# Candidate mutants of one file: (line, kind, operator, old, new)
def file_candidates(lines):
    found = []
    in_port_list = False
    stmt_lhs = ""
    constant_lines = constant_function_lines(lines)
    flags = single_bit_names(lines)
    reset_depth = 0
    depth = 0
    for number, raw in enumerate(lines, start=1):
        code = strip_comment(raw).rstrip()
        text = code.strip()
        opens = len(re.findall(r"\bbegin\b", text))
        closes = len(re.findall(r"\bend\b", text))
        depth_before = depth
        depth += opens - closes
        if reset_depth and depth_before - closes < reset_depth:
            reset_depth = 0
        in_reset = reset_depth > 0
        if re.match(r"^(end\s+)?(else\s+)?if\s*\(\s*!\s*rst_n\s*\)\s*begin", text):
            reset_depth = depth
        if not text or number in constant_lines:
            continue
        if re.search(r"\bbegin\s*:\s*\w+", text) and re.match(r"^(end\s+)?(else\s+)?if\b", text):
            continue
        if re.match(r"^(assign\s+|wire\s+(\[[^\]]*\]\s*)?)?unused", text):
            continue
        if text.startswith("module"):
            in_port_list = True
        if in_port_list:
            if text.endswith(");"):
                in_port_list = False
            continue
        if SKIP_START.match(text) and not RE_IF.match(code):
            if not (text.startswith("wire") and "=" in text):
                continue
        if RE_CASE.match(text):
            continue
        prefix = ""
        body = code
        label = RE_LABEL.match(code)
        if label and not re.match(r"^\s*(assign|wire|if)\b", code):
            rest = label.group("rest")
            if not rest.strip() or rest.strip().startswith("begin"):
                continue
            prefix = label.group("label")
            body = rest
        m_if = RE_IF.match(body)
        m_stmt = RE_ASSIGN_STMT.match(body)
        if m_if:
            cond = m_if.group("cond")
            if re.fullmatch(r"\s*!?\s*rst_n\s*", cond):
                continue
            kind = "control"
            op, new_cond = mutate_region(cond, "if")
            if op is None:
                continue
            new_body = m_if.group("head") + new_cond + m_if.group("tail")
        elif m_stmt:
            stmt_lhs = lhs_name(body)
            rhs = m_stmt.group("rhs")
            kind = classify(stmt_lhs, rhs, False, flags)
            op, new_rhs = mutate_region(rhs, "stmt")
            if op is None:
                continue
            new_body = m_stmt.group("head") + new_rhs + m_stmt.group("tail")
        else:
            if re.match(r"^\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*(<=|=)(?!=)", body):
                stmt_lhs = lhs_name(body)
                start = re.match(r"^\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*(<=|=)", body).end()
                region = body[start:]
                head = body[:start]
            elif re.match(r"^\s*(assign|wire)\b", body) and "=" in body:
                stmt_lhs = lhs_name(body)
                start = body.index("=") + 1
                region = body[start:]
                head = body[:start]
            else:
                region = body
                head = ""
            if not re.search(r"[&|^~!=<>+\-?]", region):
                continue
            kind = classify(stmt_lhs, region, False, flags)
            op, new_region = mutate_region(region, "cont")
            if op is None:
                continue
            new_body = head + new_region
        old = (prefix + body).strip()
        new = (prefix + new_body).strip()
        if old == new:
            continue
        if in_reset:
            kind = "control"
        found.append((number, kind, op, old, new))
    return found


# Lines that name a stash signal, action or step, and every line of the
# blocks and case arms that such a line opens
def stash_flow_lines(lines):
    marked = set()
    stack = []
    label = False
    for number, raw in enumerate(lines, start=1):
        text = strip_comment(raw).strip()
        if not text:
            continue
        names = bool(STASH_FLOW_NAME.search(text))
        inside = any(stack)
        if names or inside or label:
            marked.add(number)
        opened = names or label
        label = opened and text.endswith(":")
        for word in re.findall(r"\b(begin|end)\b", text):
            if word == "end":
                if stack:
                    stack.pop()
            else:
                stack.append(inside or opened)
    return marked


def git_lines(commit, path):
    out = subprocess.run(["git", "show", f"{commit}:{path}"], check=True, capture_output=True, text=True)
    return out.stdout.split("\n")


# Numbers of the lines that a commit range added or changed in a file
def changed_lines(since, commit, path):
    out = subprocess.run(["git", "diff", "-U0", since, commit, "--", path],
                         check=True, capture_output=True, text=True).stdout
    numbers = set()
    for m in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", out, re.MULTILINE):
        start, count = int(m.group(1)), int(m.group(2) or "1")
        numbers.update(range(start, start + count))
    return numbers


def cmd_candidates(args):
    listing = subprocess.run(["git", "ls-tree", "-r", "--name-only", args.commit, "rtl"],
                             check=True, capture_output=True, text=True).stdout.split()
    files = sorted(p for p in listing if p.endswith(".v") and os.path.dirname(p) + "/" in RTL_GLOBS)
    for path in files:
        unit, test = unit_of(path)
        if unit is None:
            print(f"[mutants] no unit for {path}, skipped", file=sys.stderr)
            continue
        lines = git_lines(args.commit, path)
        flow = stash_flow_lines(lines) if unit in STASH_FLOW_GROUPS else set()
        changed = changed_lines(args.since, args.commit, path) if args.since else None
        for number, kind, op, old, new in file_candidates(lines):
            if changed is not None and number not in changed:
                continue
            line_unit, line_test = STASH_FLOW_UNIT if number in flow else (unit, test)
            print("\t".join([path, str(number), line_unit, kind, op, line_test, old, new]))


def read_table(path):
    header = []
    rows = []
    if not os.path.exists(path):
        return header, rows
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith("#"):
                header.append(line)
            elif line and not line.startswith("id\t"):
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return header, rows


# Replace the table in one step, because a running mutant run reads it row by row
def write_table(path, header, rows):
    temp = path + ".new"
    with open(temp, "w") as handle:
        for line in header:
            handle.write(line + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")
    os.replace(temp, path)


# Take shuffled candidates: one per required group first, then in shuffled order
def cmd_pick(args):
    header, rows = read_table(args.table)
    taken = {(r["file"], r["line"]) for r in rows}
    files = re.compile(args.files) if args.files else None

    # A draw over named files counts its cap over those files alone
    def group_of(row):
        return "files" if files else row["unit"]

    group_count = {}
    for r in rows:
        if files and not files.search(r["file"]):
            continue
        group_count[group_of(r)] = group_count.get(group_of(r), 0) + 1
    kind_count = {"control": 0, "datapath": 0}
    quota = {"control": args.control, "datapath": args.datapath}
    shuffled = []
    for line in sys.stdin:
        fields = line.rstrip("\n").split("\t")
        if len(fields) != 8:
            continue
        path, number, unit, kind, op, test, old, new = fields
        if (path, number) in taken:
            continue
        if args.unit and unit != args.unit:
            continue
        if files and not files.search(path):
            continue
        shuffled.append(dict(file=path, line=number, unit=unit, kind=kind, operator=op, test=test,
                             outcome="not run", old=old, new=new))
    picked = []

    def take(cand):
        picked.append(cand)
        taken.add((cand["file"], cand["line"]))
        group_count[group_of(cand)] = group_count.get(group_of(cand), 0) + 1
        kind_count[cand["kind"]] += 1

    # One row per required group, alternating the kind asked for
    if not rows:
        want = "control"
        for group in REQUIRED_GROUPS:
            order = [want, "datapath" if want == "control" else "control"]
            for kind in order:
                if kind_count[kind] >= quota[kind]:
                    continue
                match = next((c for c in shuffled if c["unit"] == group and c["kind"] == kind
                              and (c["file"], c["line"]) not in taken), None)
                if match:
                    take(match)
                    want = order[1]
                    break
            else:
                print(f"[mutants] no candidate in group {group}", file=sys.stderr)

    for cand in shuffled:
        if kind_count["control"] >= quota["control"] and kind_count["datapath"] >= quota["datapath"]:
            break
        if (cand["file"], cand["line"]) in taken:
            continue
        if kind_count[cand["kind"]] >= quota[cand["kind"]]:
            continue
        if group_count.get(group_of(cand), 0) >= GROUP_CAP:
            continue
        take(cand)

    removed = [int(m) for line in header for m in re.findall(r"^# Removed M(\d+)", line)]
    next_id = max([int(r["id"][1:]) for r in rows] + removed + [0]) + 1
    for cand in picked:
        cand["id"] = f"M{next_id:02d}"
        next_id += 1
    if not header:
        header = list(TABLE_HEADER)
    header.extend(args.note)
    write_table(args.table, header, rows + picked)
    print(f"[mutants] {len(picked)} rows added ({kind_count['control']} control, "
          f"{kind_count['datapath']} datapath), table has {len(rows) + len(picked)}")


def cmd_row(args):
    _, rows = read_table(args.table)
    for row in rows:
        if row["id"] == args.id:
            print("\t".join(row[c] for c in COLUMNS))
            return
    print(f"[mutants] no row {args.id}", file=sys.stderr)
    sys.exit(1)


def cmd_ids(args):
    _, rows = read_table(args.table)
    for row in rows:
        outcome = re.split(r"[ :,]", row["outcome"])[0] if row["outcome"] else "none"
        print(row["id"], row["test"], outcome)


# Line of a row in a tree, where the line may have moved but not changed
def find_line(row, tree):
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return None, None
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number, lines
    # Take the nearest copy of the line, and none when two are equally near
    hits = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
    hits.sort(key=lambda hit: abs(hit - number))
    if len(hits) == 1 or (len(hits) > 1 and abs(hits[0] - number) < abs(hits[1] - number)):
        return hits[0], lines
    return None, lines


# Apply one row to a copy
def cmd_apply(args):
    _, rows = read_table(args.table)
    row = next((r for r in rows if r["id"] == args.id), None)
    if row is None:
        print(f"[mutants] no row {args.id}", file=sys.stderr)
        sys.exit(1)
    path = os.path.join(args.tree, row["file"])
    where, lines = find_line(row, args.tree)
    if where is None:
        print("gone")
        return
    indent = lines[where - 1][:len(lines[where - 1]) - len(lines[where - 1].lstrip())]
    lines[where - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    print(where)


# Remove a row whose mutant does not build or whose line is gone
def cmd_remove(args):
    header, rows = read_table(args.table)
    if not any(r["id"] == args.id for r in rows):
        print(f"[mutants] no row {args.id}", file=sys.stderr)
        sys.exit(1)
    rows = [r for r in rows if r["id"] != args.id]
    header.append(f"# Removed {args.id}: {args.reason}")
    write_table(args.table, header, rows)


# Check every row against a tree, and with --write move rows whose line moved
def cmd_lines(args):
    header, rows = read_table(args.table)
    gone = 0
    for row in rows:
        where, _ = find_line(row, args.tree)
        if where is None:
            print(f"[mutants] {row['id']}: line gone from {row['file']}")
            gone += 1
        elif where != int(row["line"]):
            print(f"[mutants] {row['id']}: {row['file']} line {row['line']} moved to {where}")
            row["line"] = str(where)
    if args.write:
        write_table(args.table, header, rows)
    if gone:
        sys.exit(1)


# Change the test or outcome of one row
def cmd_set(args):
    header, rows = read_table(args.table)
    row = next((r for r in rows if r["id"] == args.id), None)
    if row is None:
        print(f"[mutants] no row {args.id}", file=sys.stderr)
        sys.exit(1)
    for item in args.fields:
        key, _, value = item.partition("=")
        if key not in ("test", "outcome") or "\t" in value:
            print(f"[mutants] only test and outcome may change: {item}", file=sys.stderr)
            sys.exit(1)
        row[key] = value
    write_table(args.table, header, rows)


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    p = sub.add_parser("candidates")
    p.add_argument("--commit", default="HEAD")
    p.add_argument("--since", default="", help="list only lines changed since this commit")
    p.set_defaults(func=cmd_candidates)
    p = sub.add_parser("pick")
    p.add_argument("--table", required=True)
    p.add_argument("--control", type=int, default=15)
    p.add_argument("--datapath", type=int, default=15)
    p.add_argument("--note", action="append", default=[])
    p.add_argument("--unit", default="", help="draw only from this unit group")
    p.add_argument("--files", default="", help="draw only from files whose path matches")
    p.set_defaults(func=cmd_pick)
    p = sub.add_parser("row")
    p.add_argument("--table", required=True)
    p.add_argument("id")
    p.set_defaults(func=cmd_row)
    p = sub.add_parser("ids")
    p.add_argument("--table", required=True)
    p.set_defaults(func=cmd_ids)
    p = sub.add_parser("apply")
    p.add_argument("--table", required=True)
    p.add_argument("--tree", required=True)
    p.add_argument("id")
    p.set_defaults(func=cmd_apply)
    p = sub.add_parser("lines")
    p.add_argument("--table", required=True)
    p.add_argument("--tree", required=True)
    p.add_argument("--write", action="store_true")
    p.set_defaults(func=cmd_lines)
    p = sub.add_parser("remove")
    p.add_argument("--table", required=True)
    p.add_argument("--reason", required=True)
    p.add_argument("id")
    p.set_defaults(func=cmd_remove)
    p = sub.add_parser("set")
    p.add_argument("--table", required=True)
    p.add_argument("id")
    p.add_argument("fields", nargs="+")
    p.set_defaults(func=cmd_set)
    args = parser.parse_args()
    args.func(args)


if __name__ == "__main__":
    main()

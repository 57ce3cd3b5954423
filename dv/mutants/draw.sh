#!/usr/bin/env bash
# Draw mutant rows and append them to dv/mutants/mutants.tsv.
# usage: dv/mutants/draw.sh SEED COUNT UNIT... | --list UNIT... | --activate UNIT
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
cd "$root"

# Units and their files
unit_files() {
  case $1 in
    rtr) echo rtl/net/cz_rtr.sv rtl/net/cz_rtr_input.sv rtl/net/cz_rtr_output.sv \
      rtl/net/cz_rtr_salloc.sv rtl/net/cz_rtr_valloc.sv ;;
    route) echo rtl/net/cz_route.sv ;;
    ni) echo rtl/net/cz_ni.sv rtl/net/cz_ni_rx.sv rtl/net/cz_ni_src.sv rtl/net/cz_ni_tx.sv ;;
    mem) echo rtl/coh/cz_mem.sv ;;
    csr) echo rtl/top/cz_csr.sv ;;
    cfg_rx) echo rtl/top/cz_cfg_rx.sv ;;
    agent) echo rtl/coh/cz_agent.sv rtl/coh/cz_agent_rx.sv rtl/coh/cz_agent_tx.sv rtl/coh/cz_agent_mshr.sv \
      rtl/coh/cz_agent_wb.sv rtl/coh/cz_agent_probe.sv rtl/coh/cz_agent_fill.sv ;;
    home) echo rtl/coh/cz_home.sv rtl/coh/cz_home_pipe.sv rtl/coh/cz_home_trk.sv rtl/coh/cz_home_seq.sv \
      rtl/coh/cz_home_tx.sv rtl/coh/cz_home_action.sv rtl/coh/cz_home_resp.sv rtl/coh/cz_home_lbuf.sv ;;
    dir) echo rtl/coh/cz_dir.sv rtl/coh/cz_dir_match.sv rtl/coh/cz_dir_victim.sv rtl/coh/cz_dir_ecc_enc.sv \
      rtl/coh/cz_dir_ecc_chk.sv rtl/coh/cz_dir_ecc_fix.sv ;;
    reach) echo rtl/net/cz_reach.sv ;;
    tile) echo rtl/top/cz_tile.sv ;;
    *)
      echo "draw: unit $1 has no file list" >&2
      return 1
      ;;
  esac
}

# Unit-to-test map. A unit whose tests are not in the regression yet maps to
# "-", and its rows are drawn inactive.
unit_test() {
  case $1 in
    rtr) echo rtr_rsp_random_stall ;;
    route) echo rtr_rsp_route ;;
    ni) echo ni_unit_s1 ;;
    mem) echo mem_mixed ;;
    csr) echo csr_commit_k8 ;;
    cfg_rx) echo csr_errors_k8 ;;
    agent) echo agent_stalls ;;
    home | dir) echo home_random_hot ;;
    reach) echo reach_fv_k4 ;;
    tile) echo top_random_k2 ;;
    *)
      echo "draw: unit $1 has no test" >&2
      return 1
      ;;
  esac
}

# The test must be listed for the full build
check_test() {
  local test=$1
  [ "$test" = - ] && return 0
  if ! sed -e 's/#.*//' dv/*/tests.list | awk -v t="$test" '$1 == t && ($2 == "all" || $2 == "full") {found = 1} END {exit !found}'; then
    echo "draw: test $test is not in any tests.list for the full build" >&2
    return 1
  fi
}

# Candidate lines of one unit: UNIT FILE LINE CLASS OPERATOR OLD NEW, where
# OPERATOR is "-" when no operator applies to the line.
candidates() {
  local unit=$1
  # shellcheck disable=SC2046
  python3 - "$unit" $(unit_files "$unit") <<'EOF'
import re
import sys

unit = sys.argv[1]

KEYWORDS = {
    "assign", "if", "else", "case", "casez", "casex", "unique", "unique0", "priority",
    "return", "begin", "end", "for", "foreach", "while", "default", "endcase",
    "always", "always_ff", "always_comb", "always_latch", "initial", "final",
}
DECL = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|shortint|longint|localparam|parameter|typedef|"
    r"genvar|function|endfunction|task|endtask|import|export|input|output|inout|enum|struct|"
    r"union|var|automatic|static|const)\b")
USER_DECL = re.compile(r"^(\w+)(::\w+)?(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*(=|;|,|$)")
INSTANCE = re.compile(r"^(\w+)\b(::\w+)?\s*(#\s*\(|\w+\s*\()")
LABEL_ONLY = re.compile(r"^\w+\s*:$")
CASE_ITEM = re.compile(r"^[\w:'.]+(\s*,\s*[\w:'.]+)*\s*:(?!:)")
CONTROL_WORDS = {
    "valid", "vld", "ready", "rdy", "state", "en", "enable", "count", "cnt", "ptr", "pointer",
    "credit", "credits", "grant", "gnt", "req", "request", "busy", "full", "empty", "pending",
    "pend", "stall", "lock", "locked", "sel", "select", "head", "tail", "last", "first",
    "done", "start", "ack", "hold", "alloc", "free", "active", "fire", "push", "pop", "write",
    "read", "we", "re", "take", "issue", "stop", "clear", "clr", "set", "go", "idle", "wait",
    "commit", "retire", "flush", "kill", "drop", "winner", "win", "slot", "beat", "age",
    "oldest", "mask", "allow", "allowed", "usable", "good", "live", "alive", "inject", "irq",
}
CONDITION = re.compile(r"^(end\s+)?(else\s+)?(if|unique\s+case|priority\s+case|case|casez)\b")


def strip_comments(text, in_block):
    out = []
    i = 0
    while i < len(text):
        if in_block:
            j = text.find("*/", i)
            if j < 0:
                return "".join(out), True
            i = j + 2
            in_block = False
        elif text.startswith("/*", i):
            in_block = True
            i += 2
        elif text.startswith("//", i):
            break
        else:
            out.append(text[i])
            i += 1
    return "".join(out), in_block


def bracket_depths(code):
    depth = 0
    result = []
    for ch in code:
        if ch == "[":
            depth += 1
        result.append(depth)
        if ch == "]":
            depth -= 1
    return result


def prev_char(code, i):
    j = i - 1
    while j >= 0 and code[j] == " ":
        j -= 1
    return code[j] if j >= 0 else ""


def binary_left(code, i):
    c = prev_char(code, i)
    return c.isalnum() or c in "_)]'}"


def find_binary(code, op, skip_before, skip_after, in_brackets_ok=True):
    depths = bracket_depths(code)
    start = 0
    while True:
        i = code.find(op, start)
        if i < 0:
            return -1
        start = i + 1
        before = code[i - 1] if i > 0 else ""
        after = code[i + len(op)] if i + len(op) < len(code) else ""
        if before in skip_before or after in skip_after:
            continue
        if not in_brackets_ok and depths[i] > 0:
            continue
        if not binary_left(code, i):
            continue
        return i


def find_unary(code, op, skip_after, skip_before=""):
    start = 0
    while True:
        i = code.find(op, start)
        if i < 0:
            return -1
        start = i + 1
        after = code[i + 1] if i + 1 < len(code) else ""
        before = code[i - 1] if i > 0 else ""
        if after in skip_after or (before and before in skip_before):
            continue
        return i


def replace_at(code, i, old, new):
    return code[:i] + new + code[i + len(old):]


def mutate(code, in_ff):
    """Apply the first operator of the fixed list that fits; return (name, new code)."""
    m = re.search(r"(?<![=!<>])==(?!=)", code)
    if m:
        return "eq-to-ne", replace_at(code, m.start(), "==", "!=")
    m = re.search(r"!=(?!=)", code)
    if m:
        return "ne-to-eq", replace_at(code, m.start(), "!=", "==")
    m = re.search(r"(?<![<=!>])<(?![<=])", code)
    if m:
        return "lt-to-gt", replace_at(code, m.start(), "<", ">")
    m = re.search(r"(?<![-=|>])>(?![>=])", code)
    if m:
        return "gt-to-lt", replace_at(code, m.start(), ">", "<")
    i = code.find("&&")
    if i >= 0:
        return "and-to-or", replace_at(code, i, "&&", "||")
    i = code.find("||")
    if i >= 0:
        return "or-to-and", replace_at(code, i, "||", "&&")
    m = re.search(r"1'b1\b", code)
    if m:
        return "one-to-zero", replace_at(code, m.start(), "1'b1", "1'b0")
    m = re.search(r"1'b0\b", code)
    if m:
        return "zero-to-one", replace_at(code, m.start(), "1'b0", "1'b1")
    i = find_binary(code, "+", "+", "+:=", in_brackets_ok=False)
    if i >= 0:
        return "plus-to-minus", replace_at(code, i, "+", "-")
    i = find_binary(code, "-", "-", "-:=>", in_brackets_ok=False)
    if i >= 0:
        return "minus-to-plus", replace_at(code, i, "-", "+")
    i = find_binary(code, "&", "&~", "&=")
    if i >= 0:
        return "band-to-bor", replace_at(code, i, "&", "|")
    i = find_binary(code, "|", "|~", "|=-")
    if i >= 0:
        return "bor-to-band", replace_at(code, i, "|", "&")
    i = find_binary(code, "^", "~", "~=")
    if i >= 0:
        return "xor-to-band", replace_at(code, i, "^", "&")
    i = find_unary(code, "!", "=")
    if i >= 0:
        return "drop-not", replace_at(code, i, "!", "")
    i = find_unary(code, "~", "^", "^")
    if i >= 0:
        return "drop-invert", replace_at(code, i, "~", "")
    if in_ff:
        m = re.match(r"^(\s*)([\w.\[\]]+)(\s*<=\s*)(.+);(\s*)$", code)
        if m and m.group(4).strip() != m.group(2):
            return "stuck-register", m.group(1) + m.group(2) + m.group(3) + m.group(2) + ";" + m.group(5)
    return None, code


def lhs_name(stmt):
    s = re.sub(r"^(assign\s+)", "", stmt.strip())
    s = re.sub(r"^[\w:'.]+(\s*,\s*[\w:'.]+)*\s*:(?!:)\s*", "", s)  # case item label
    m = re.match(r"^([\w.]+)(\s*\[[^\]]*\])*\s*(<=|=|\+=|-=|\|=|&=)", s)
    return m.group(1) if m else ""


def is_control(stmt_first, lhs):
    head = stmt_first.strip()
    if CONDITION.match(head) or CASE_ITEM.match(head):
        return True
    if "?" in stmt_first:
        return True
    parts = set()
    for field in lhs.split("."):
        parts.update(p for p in field.lower().split("_") if p)
    parts -= {"r", "nxt", "o", "i", "q", "d"}
    return bool(parts & CONTROL_WORDS)


def base_name(name):
    return name.split(".")[0]


def check_only_lines(lines):
    """Lines of logic whose results reach only assertions, or nothing at all.

    Each always statement and continuous assignment is owned by the names it
    assigns, and a condition by every name its block assigns. A name stays
    check-only until some line read by real logic (a statement owned by a
    name that is not check-only, an instance, a function) mentions it. The
    lines owned by check-only names alone are returned.
    """
    code = []
    in_block = False
    for number, raw in enumerate(lines, start=1):
        text, in_block = strip_comments(raw, in_block)
        text = text.strip()
        if text:
            code.append((number, text))

    REAL = None
    owner = {}           # line -> set of names, or REAL
    block_lines = []     # lines of the open always block that take its names
    block_names = set()
    block_depth = None
    block_single = False
    stmt_names = None    # names of an open multi-line statement
    skip_until = None    # ";" or an end keyword: assertion or declaration text
    depth = 0
    assigned = set()
    for number, text in code:
        depth_before = depth
        for word in re.findall(r"\b(begin|end)\b", text):
            depth += 1 if word == "begin" else -1
        if skip_until:
            if (skip_until == ";" and text.endswith(";")) or re.search(r"\b" + skip_until + r"\b", text):
                skip_until = None
            continue
        if text.startswith("`"):
            continue
        m = re.match(r"^(property|sequence)\b", text)
        if m:
            skip_until = "end" + m.group(1)
            continue
        if LABEL_ONLY.match(text) or re.search(r"\b(assert|assume|cover|restrict)\b", text):
            if not text.endswith(";") and not LABEL_ONLY.match(text):
                skip_until = ";"
            continue
        if DECL.match(text) or (USER_DECL.match(text) and USER_DECL.match(text).group(1) not in KEYWORDS):
            if not text.endswith(";") and not text.endswith(","):
                skip_until = ";"
            continue

        if block_depth is None and re.match(r"^(always_ff|always_comb|always_latch|always)\b", text):
            block_depth = depth_before
            block_lines = [number]
            block_names = set()
            stmt_names = None
            # a block without begin is one statement
            block_single = depth <= block_depth
            continue
        if block_depth is not None:
            if stmt_names is not None:
                owner[number] = stmt_names
            else:
                lhs = base_name(lhs_name(text))
                if lhs:
                    stmt_names = {lhs}
                    owner[number] = stmt_names
                    block_names.add(lhs)
                    assigned.add(lhs)
                else:
                    block_lines.append(number)
            if text.endswith(";") or text.endswith("begin") or re.search(r"\bbegin\s*:\s*\w+$", text):
                stmt_names = None
            if (depth <= block_depth and not block_single) or (block_single and text.endswith(";")):
                for line in block_lines:
                    owner[line] = block_names if block_names else REAL
                block_depth = None
            continue

        if stmt_names is not None:
            owner[number] = stmt_names
        elif re.match(r"^assign\b", text):
            lhs = base_name(lhs_name(text))
            if lhs:
                stmt_names = {lhs}
                assigned.add(lhs)
            else:
                stmt_names = REAL
            owner[number] = stmt_names
            if text.endswith(";"):
                stmt_names = None
            continue
        else:
            owner[number] = REAL
        if text.endswith(";"):
            stmt_names = None

    only = {name for name in assigned if not name.startswith("o_")}
    texts = dict(code)
    changed = True
    while changed:
        changed = False
        for number, names in owner.items():
            if names is not REAL and names <= only:
                continue
            read = set(re.findall(r"\b[A-Za-z_]\w*\b", texts[number])) & only
            if read:
                only -= read
                changed = True
    return {number for number, names in owner.items() if names is not REAL and names and names <= only}


for path in sys.argv[2:]:
    with open(path) as handle:
        lines = handle.read().split("\n")
    check_only = check_only_lines(lines)
    in_block = False
    cond_stack = []      # True where the enclosing `ifdef branch is compiled in the full build
    skip_until_semi = False  # module headers, instances, assertions, declarations
    skip_paren = 0
    skip_block = None    # property/sequence/covergroup ... end keyword
    in_module_header = False
    stmt_open = False
    stmt_first = ""
    stmt_lhs = ""
    stmt_skip = False
    ff_depth = None
    proc_depth = None
    in_function = False
    checks_depth = None
    depth = 0
    for number, raw in enumerate(lines, start=1):
        code, in_block = strip_comments(raw, in_block)
        text = code.strip()
        if not text:
            continue

        # Preprocessor, full build: no CZ_NO_* define and no SYNTHESIS
        m = re.match(r"^`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", text)
        if m:
            kind = m.group(1)
            if kind == "ifdef":
                cond_stack.append(False)
            elif kind == "ifndef":
                cond_stack.append(m.group(2) != "SYNTHESIS")
            elif kind == "elsif":
                cond_stack[-1] = False
            elif kind == "else":
                cond_stack[-1] = not cond_stack[-1]
            else:
                cond_stack.pop()
            continue
        if text.startswith("`"):
            continue
        compiled = all(cond_stack)

        # Begin/end depth, for always_ff scope
        words = re.findall(r"\b(begin|end|always_ff)\b", text)
        depth_before = depth
        for w in words:
            if w == "begin":
                depth += 1
            elif w == "end":
                depth -= 1
        if re.match(r"^always_ff\b", text):
            ff_depth = depth_before
        in_ff = ff_depth is not None and depth_before > ff_depth
        if ff_depth is not None and depth <= ff_depth and not re.match(r"^always_ff\b", text):
            ff_depth = None
        opens_proc = re.match(r"^(always_comb|always_ff|always_latch|always|initial|final)\b", text)
        if opens_proc:
            proc_depth = depth_before
        procedural = in_function or (proc_depth is not None and depth_before > proc_depth)
        if proc_depth is not None and depth <= proc_depth and not opens_proc:
            proc_depth = None
        if re.match(r"^endfunction\b", text):
            in_function = False

        # Blocks that are not logic
        if skip_block:
            if skip_block == "}" and text.startswith("}") or re.search(r"\b" + skip_block + r"\b", text):
                skip_block = None
            continue
        m = re.match(r"^(property|sequence|covergroup|function|task)\b", text)
        if m:
            skip_block = {"property": "endproperty", "sequence": "endsequence",
                          "covergroup": "endgroup", "function": None, "task": None}[m.group(1)]
            if m.group(1) in ("function", "task"):
                skip_block = None
                in_function = True
                # the header runs to its semicolon; the body is logic
                if not text.endswith(";"):
                    skip_until_semi = True
            continue
        # Checks: from an assertion to the end of its block, and generate
        # blocks named as checks, hold only logic that serves assertions
        if re.match(r"^endmodule\b", text):
            checks_depth = None
            continue
        if checks_depth is None and (LABEL_ONLY.match(text)
                                     or re.search(r"\b(assert|assume|cover)\s+property\b", text)
                                     or re.search(r"\bbegin\s*:\s*\w*check", text)):
            checks_depth = depth_before + (1 if re.search(r"\bbegin\s*:", text) else 0)
        if checks_depth is not None:
            if depth < checks_depth:
                checks_depth = None
            continue
        if in_module_header:
            if re.search(r"\)\s*;\s*$", text):
                in_module_header = False
            continue
        if re.match(r"^(module|interface|program)\b", text):
            in_module_header = not re.search(r"\)\s*;\s*$", text) and not text.endswith(";")
            continue
        if skip_paren:
            skip_paren += text.count("(") - text.count(")")
            if skip_paren <= 0 and text.endswith(";"):
                skip_paren = 0
            elif skip_paren <= 0:
                skip_paren = 1 if not text.endswith(";") else 0
            continue
        if skip_until_semi:
            if text.endswith(";"):
                skip_until_semi = False
            continue

        if not stmt_open:
            first = text
            skip = False
            if LABEL_ONLY.match(text) or re.search(r"\b(assert|assume|cover|restrict)\b", text):
                skip = True
            elif re.match(r"^(endmodule|endfunction|endtask|endgenerate|generate|endcase|end|begin|else|"
                          r"always_comb|always_ff|always|initial|final)\b", text) \
                    and not CONDITION.match(text):
                skip = True
            elif re.match(r"^for\b", text):
                skip = True
            elif CONDITION.match(text) and not procedural:
                # generate if and case: elaboration, not logic
                skip = True
            elif DECL.match(text):
                skip = True
                if "{" in text and "}" not in text:
                    skip_block = "}"
                    continue
            else:
                m = USER_DECL.match(text)
                if m and m.group(1) not in KEYWORDS:
                    skip = True
                m = INSTANCE.match(text)
                if m and m.group(1) not in KEYWORDS:
                    skip_paren = max(1, text.count("(") - text.count(")"))
                    if text.endswith(");"):
                        skip_paren = 0
                    continue
            if LABEL_ONLY.match(text):
                # a label line stands before an assertion
                skip_until_semi = True
                continue
            if skip and re.search(r"\b(assert|assume|cover|restrict)\b", text) and not text.endswith(";"):
                skip_until_semi = True
                continue
            stmt_first = first
            stmt_lhs = lhs_name(first)
            stmt_skip = skip
            # a statement runs until a semicolon, or is a block opener
            stmt_open = not (text.endswith(";") or text.endswith("begin") or text.endswith(":")
                             or re.search(r"\bbegin\s*:\s*\w+$", text) or text == "end"
                             or CONDITION.match(text) and text.endswith(")"))
        else:
            stmt_open = not text.endswith(";")

        if stmt_skip or not compiled:
            continue
        if re.match(r"^(end|begin|else|endcase)(\s+(begin|else))*(\s*:\s*\w+)?$", text):
            continue
        if re.match(r"^(always_ff|always_comb)\b", text):
            continue
        if number in check_only:
            continue

        cls = "control" if is_control(stmt_first, stmt_lhs) else "data"
        op, new_code = mutate(code, in_ff)
        old = raw.strip()
        if op is None:
            op, new = "-", "-"
        else:
            new = (new_code + raw[len(code):]).strip() if raw.startswith(code) else new_code.strip()
        print("\t".join([unit, path, str(number), cls, op, old, new]))
EOF
}

# Apportion COUNT over weights by largest remainder; ties go to the earlier
apportion() {
  local count=$1
  shift
  awk -v count="$count" '
    { name[NR] = $1; weight[NR] = $2; total += $2 }
    END {
      given = 0
      for (i = 1; i <= NR; i++) {
        exact = count * weight[i] / total
        share[i] = int(exact)
        rest[i] = exact - share[i]
        given += share[i]
      }
      while (given < count) {
        best = 0
        for (i = 1; i <= NR; i++) if (best == 0 || rest[i] > rest[best]) best = i
        share[best]++
        rest[best] = -1
        given++
      }
      for (i = 1; i <= NR; i++) print name[i], share[i]
    }' <<<"$*"
}

# The random bytes come from an AES stream keyed by the seed, so a draw
# repeats exactly on the same RTL.
random_bytes() {
  openssl enc -aes-256-ctr -pass pass:"$1" -pbkdf2 -nosalt </dev/zero 2>/dev/null
}

if [ "${1:-}" = --list ]; then
  shift
  for unit in "$@"; do candidates "$unit"; done
  exit 0
fi

if [ "${1:-}" = --activate ]; then
  unit=$2
  test=$(unit_test "$unit")
  if [ "$test" = - ]; then
    echo "draw: unit $unit has no test in the map yet" >&2
    exit 1
  fi
  check_test "$test"
  awk -F'\t' -v OFS='\t' -v unit="$unit" -v test="$test" '
    /^#/ || $1 == "id" { print; next }
    $2 == unit { if ($9 == "-") $9 = test; $10 = "yes" }
    { print }' "$table" >"$table.new"
  mv "$table.new" "$table"
  exit 0
fi

if [ $# -lt 3 ]; then
  echo "usage: $0 SEED COUNT UNIT... | --list UNIT... | --activate UNIT" >&2
  exit 2
fi
seed=$1
count=$2
shift 2
units=("$@")

if [ ! -e "$table" ]; then
  {
    echo "# Deliberate test bugs, one line each. Every row is applied only to a copy of"
    echo "# the repository under build/mutants and run against its test. None of them"
    echo "# is a define, parameter or option of the product."
    printf 'id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\tactive\twaiver\n'
  } >"$table"
fi
if grep -q "^# draw $seed:" "$table"; then
  echo "draw: seed $seed was used already" >&2
  exit 1
fi
for unit in "${units[@]}"; do
  unit_files "$unit" >/dev/null
  check_test "$(unit_test "$unit")"
done

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Candidates, minus lines that an earlier draw took
awk -F'\t' '!/^#/ && $1 != "id" {print $3 "\t" $4}' "$table" | sort -u >"$work/taken"
for unit in "${units[@]}"; do candidates "$unit"; done \
  | awk -F'\t' 'FILENAME == ARGV[1] {taken[$1 "\t" $2] = 1; next} !(($2 "\t" $3) in taken)' "$work/taken" - \
  | sort -t $'\t' -k1,1 -k2,2 -k3,3n >"$work/candidates"

# Shares by logic lines, then control rows so that the table stays half control
weights=$(for unit in "${units[@]}"; do
  echo "$unit $(awk -F'\t' -v u="$unit" '$1 == u' "$work/candidates" | wc -l)"
done)
control_lines=$(for unit in "${units[@]}"; do
  echo "$unit $(awk -F'\t' -v u="$unit" '$1 == u && $4 == "control"' "$work/candidates" | wc -l)"
done)
apportion "$count" "$weights" >"$work/shares"
rows=$(awk -F'\t' '!/^#/ && $1 != "id"' "$table" | wc -l)
control_rows=$(awk -F'\t' '!/^#/ && $1 != "id" && $5 == "control"' "$table" | wc -l)
control_target=$(((rows + count + 1) / 2 - control_rows))
# Each unit gets half its share as control rows. The odd rows left over go
# to control first in the units with the largest fraction of control lines.
awk -v target="$control_target" -v weights="$weights" -v control_lines="$control_lines" '
  BEGIN {
    n = split(weights, w, "\n")
    for (i = 1; i <= n; i++) { split(w[i], f, " "); lines[f[1]] = f[2] }
    n = split(control_lines, w, "\n")
    for (i = 1; i <= n; i++) { split(w[i], f, " "); fraction[f[1]] = lines[f[1]] ? f[2] / lines[f[1]] : 0 }
  }
  { name[NR] = $1; share[NR] = $2; control[NR] = int($2 / 2); given += control[NR] }
  END {
    for (pass = 1; pass <= 2; pass++) {
      while (given < target) {
        best = 0
        for (i = 1; i <= NR; i++) {
          if (control[i] >= share[i] || done[i] || (pass == 1 && share[i] % 2 == 0)) continue
          if (best == 0 || fraction[name[i]] > fraction[name[best]]) best = i
        }
        if (best == 0) break
        control[best]++
        done[best] = 1
        given++
      }
      delete done
    }
    for (i = NR; i >= 1 && given > target; i--) if (control[i] > 0) { control[i]--; given-- }
    for (i = 1; i <= NR; i++) print name[i], control[i], share[i] - control[i]
  }' "$work/shares" >"$work/quotas"

# One shuffle over every unit, then take lines in that order while a quota is open
shuf --random-source=<(random_bytes "$seed") "$work/candidates" >"$work/shuffled"
next_id=$(awk -F'\t' '!/^#/ && $1 != "id" {n = substr($1, 2) + 0; if (n > max) max = n} END {print max + 1}' "$table")
tests=$(for unit in "${units[@]}"; do echo "$unit $(unit_test "$unit")"; done)
drawn=$(awk -F'\t' -v OFS='\t' -v next_id="$next_id" -v tests="$tests" '
  NR == FNR { split($0, q, " "); quota[q[1] "\tcontrol"] = q[2]; quota[q[1] "\tdata"] = q[3]; next }
  BEGIN {
    n = split(tests, t, "\n")
    for (i = 1; i <= n; i++) { split(t[i], f, " "); test[f[1]] = f[2] }
  }
  {
    key = $1 "\t" $4
    if ($5 == "-" || quota[key] <= 0) next
    quota[key]--
    active = test[$1] == "-" ? "no" : "yes"
    printf "M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t-\n", next_id++, $1, $2, $3, $4, $5, $6, $7, test[$1], active
  }
  END { for (k in quota) if (quota[k] > 0) { print "draw: no line left for " k > "/dev/stderr"; bad = 1 } exit bad }
  ' "$work/quotas" "$work/shuffled")

# The digest of the units' files tells a later reader whether this RTL is
# still there to repeat the draw on
# shellcheck disable=SC2046
digest=$(for unit in "${units[@]}"; do cat $(unit_files "$unit"); done | sha256sum | cut -c1-12)
{
  echo "# draw $seed: $count rows over ${units[*]}, RTL digest $digest"
  sort -t $'\t' -k1,1 <<<"$drawn"
} >>"$table"
echo "draw: $count rows over ${units[*]} appended to the table"
awk '{print "  " $1 ": " $2 " control, " $3 " data"}' "$work/quotas"

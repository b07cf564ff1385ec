#!/usr/bin/env python3
# =============================================================================
# draw.py : draw one-line RTL mutants into the mutant table
# =============================================================================

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

SEED = "hondo-osd-mutants"
COLUMNS = ["id", "file", "line", "old", "new", "test", "kind", "operator"]

# The package holds only types and the top only wiring. The RAM model stands
# in for a macro and is not taped out.
EXCLUDED = {
    "rtl/hdo_pkg.sv",
    "rtl/hdo_top.sv",
    "rtl/hdo_ram_sp_model.sv",
    "rtl/hdo_grand_pkg.sv",
    "rtl/hdo_grand_top.sv",
    "rtl/hdo_comb_pkg.sv",
    "rtl/hdo_comb_top.sv",
}

# Test of make test expected to catch a fault in each file
DEFAULT_TEST = "top/golay_stop_off"
TESTS = {
    "rtl/hdo_rank.sv": "unit/rank",
    "rtl/hdo_gje.sv": "unit/gje",
    "rtl/hdo_gje_pivot.sv": "unit/gje",
    "rtl/hdo_ingest.sv": "top/frame_errors",
    "rtl/hdo_metric.sv": "top/golay_runner",
    "rtl/hdo_metric_tree.sv": "top/golay_runner",
    "rtl/hdo_cand_codeword.sv": "top/golay_stop_off",
    "rtl/hdo_delay.sv": "top/golay_bgwg",
    "rtl/hdo_stop.sv": "top/golay_bgwg",
    "rtl/hdo_ctrl_regs.sv": "top/registers",
    "rtl/hdo_ctrl_seq.sv": "top/sof_while_busy",
    "rtl/hdo_ctrl_mem.sv": "top/ecc_events",
    "rtl/hdo_secded_enc.sv": "top/ecc_events",
    "rtl/hdo_secded_dec.sv": "top/ecc_events",
    "rtl/hdo_reset_sync.sv": "top/registers",
    "rtl/hdo_grand_ingest.sv": "top/grand/directed_frame_errors",
    "rtl/hdo_grand_rank.sv": "unit/grand_rank",
    "rtl/hdo_grand_gather.sv": "top/grand/directed_codes",
    "rtl/hdo_grand_search.sv": "unit/grand_search",
    "rtl/hdo_grand_search_enum.sv": "unit/grand_search",
    "rtl/hdo_grand_ctrl.sv": "top/grand/directed_codes",
    "rtl/hdo_grand_ctrl_regs.sv": "top/grand/directed_registers",
    "rtl/hdo_grand_ctrl_mem.sv": "top/grand/directed_ecc_rmw",
    "rtl/hdo_grand_ctrl_seq.sv": "top/grand/directed_abort",
    "rtl/hdo_grand_ctrl_result.sv": "top/grand/directed_fifo_full",
    "rtl/hdo_comb_ingest.sv": "top/comb/exact_0",
    "rtl/hdo_comb_store.sv": "top/comb/faults",
    "rtl/hdo_comb_merge.sv": "top/comb/values",
    "rtl/hdo_comb_ctrl.sv": "top/comb/release",
    "rtl/hdo_comb_ctrl_regs.sv": "top/comb/registers",
    "rtl/hdo_comb_ctrl_entry.sv": "top/comb/release",
    "rtl/hdo_comb_egress.sv": "top/comb/lengths",
}

# -----------------------------------------------------------------------------
# Line selection
# -----------------------------------------------------------------------------
SKIPPED_STARTS = re.compile(
    r"^(module|endmodule|package|endpackage|input|output|inout|logic|wire|reg|"
    r"bit|int|integer|localparam|parameter|typedef|import|genvar|generate|"
    r"endgenerate|for\s*\(\s*genvar|function|endfunction|task|endtask|"
    r"always_ff|always_comb|"
    r"always_latch|always|initial|final|begin|end|else\s*begin|else$|endcase|"
    r"default\s*:|struct|enum|bind|assert|assume|cover|property|endproperty|"
    r"sequence|endsequence|`|\.|\)|\(|#|\}|\{)"
)
VERIFICATION_WORDS = re.compile(r"\$(display|error|fatal|warning|info)|\bassert\b")
# Reset branches run once per test and enum items are declarations
RESET_WORDS = re.compile(r"\brst_n\w*")
ENUM_ITEM = re.compile(r"^\w+\s*=\s*[^;]*,?$")
CONTROL_WORDS = re.compile(
    r"(state|valid|ready|count|cnt|enable|_en\b|busy|done|start|flush|admit|"
    r"credit|last|pending|halt|full|empty|ptr|pointer|index|step|gap|fire|"
    r"grant|gnt|req\b|abort|stall|issue|take|load|_ce\b|_we\b)",
    re.IGNORECASE,
)
CONDITION_START = re.compile(r"^(if|else\s+if|unique\s+case|priority\s+case|case)\b")


def code_of(line):
    """Text of a line without its comment and outer whitespace."""
    return line.split("//", 1)[0].strip()


def outside_brackets(text):
    """Positions of text that are outside [] part-selects."""
    depth = 0
    keep = []
    for character in text:
        if character == "[":
            depth += 1
        keep.append(depth == 0)
        if character == "]":
            depth = max(depth - 1, 0)
    return keep


# -----------------------------------------------------------------------------
# Operators
# -----------------------------------------------------------------------------
def condition_span(text):
    """Start and end of the condition of an if, inside its parentheses."""
    found = re.search(r"\bif\s*\(", text)
    if not found:
        return None
    start = found.end()
    depth = 1
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return start, index
    return None


def invert_condition(text):
    span = condition_span(text)
    if not span:
        return None
    start, end = span
    return text[:start] + "!(" + text[start:end] + ")" + text[end:]


def stuck_enable(text):
    span = condition_span(text)
    if not span:
        return None
    start, end = span
    if text[start:end].strip() in ("1'b1", "1"):
        return None
    return text[:start] + "1'b1" + text[end:]


def replace_first(pattern, replacement):
    def operator(text):
        keep = outside_brackets(text)
        for found in re.finditer(pattern, text):
            if keep[found.start()]:
                return text[: found.start()] + replacement + text[found.end():]
        return None

    return operator


def constant_off_by_one(text):
    keep = outside_brackets(text)
    literal = r"(\d+)'([bdh])([0-9a-fA-F_]+)|(?<![\w'.])(\d+)\b(?!')"
    for found in re.finditer(literal, text):
        if not keep[found.start()]:
            continue
        if found.group(1):
            width = int(found.group(1))
            base = {"b": 2, "d": 10, "h": 16}[found.group(2)]
            value = int(found.group(3).replace("_", ""), base) + 1
            if value >= 1 << width:
                continue
            digits = {2: format(value, "b"), 10: str(value), 16: format(value, "x")}[base]
            new = f"{width}'{found.group(2)}{digits}"
        else:
            new = str(int(found.group(4)) + 1)
        return text[: found.start()] + new + text[found.end():]
    return None


def flip_bit_constant(text):
    for old, new in (("1'b1", "1'b0"), ("1'b0", "1'b1")):
        if old in text:
            return text.replace(old, new, 1)
    return None


def index_to_zero(text):
    # A select on the right of an assignment reads element 0 instead, which
    # builds for packed and unpacked arrays alike
    found = re.search(r"(=\s*.*?\b)([A-Za-z_]\w*)\[([^\[\]:]+)\]", text)
    if not found or found.group(3).strip() == "0":
        return None
    return text[: found.start(3)] + "0" + text[found.end(3):]


def drop_inversion(text):
    found = re.search(r"(?<![!=<>])[!~](?!=)(?=\s*[\w(])", text)
    if not found:
        return None
    return text[: found.start()] + text[found.end():]


OPERATORS = [
    ("invert-condition", invert_condition),
    ("and-to-or", replace_first(r"&&", "||")),
    ("plus-to-minus", replace_first(r"(?<=[\w)\]\s])\+(?![+:=])", "-")),
    ("constant-off-by-one", constant_off_by_one),
    ("eq-to-ne", replace_first(r"==", "!=")),
    ("stuck-enable", stuck_enable),
    ("xor-to-or", replace_first(r"(?<![~^])\^(?![~^])", "|")),
    ("or-to-and", replace_first(r"\|\|", "&&")),
    ("minus-to-plus", replace_first(r"(?<=[\w)\]\s])-(?![-:>=])", "+")),
    ("ne-to-eq", replace_first(r"!=", "==")),
    ("index-to-zero", index_to_zero),
    ("bitand-to-bitor", replace_first(r"(?<![&|])&(?![&=])", "|")),
    ("flip-bit-constant", flip_bit_constant),
    ("drop-inversion", drop_inversion),
]


def mutate(text, number):
    """First operator that applies, starting at a place set by the row number."""
    for step in range(len(OPERATORS)):
        name, operator = OPERATORS[(number + step) % len(OPERATORS)]
        new = operator(text)
        if new is not None and new != text:
            return name, new
    return None, None


# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------
def unit_files(list_path, skipped=()):
    files = []
    with open(list_path) as handle:
        for line in handle:
            line = line.split("//", 1)[0].strip()
            if not line or line.startswith("#"):
                continue
            if line.startswith(("-", "+")):
                sys.exit(f"{list_path}: option not supported: {line}")
            if line not in EXCLUDED and line not in skipped:
                files.append(line)
    return files


def candidates(files):
    control, datapath = [], []
    for path in files:
        if not os.path.exists(path):
            print(f"note: {path} not found, not drawn from", file=sys.stderr)
            continue
        in_block_comment = False
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                text = line.strip()
                if in_block_comment:
                    in_block_comment = "*/" not in text
                    continue
                if text.startswith("/*"):
                    in_block_comment = "*/" not in text
                    continue
                code = code_of(line)
                if not code or SKIPPED_STARTS.match(code) or ENUM_ITEM.match(code):
                    continue
                if VERIFICATION_WORDS.search(code) or RESET_WORDS.search(code):
                    continue
                if mutate(code, 0)[0] is None:
                    continue
                entry = f"{path}:{number}"
                if CONDITION_START.match(code) or CONTROL_WORDS.search(code):
                    control.append(entry)
                else:
                    datapath.append(entry)
    return control, datapath


def random_source(path, seed):
    """A fixed byte stream for shuf, from the seed alone."""
    with open(path, "wb") as handle:
        for counter in range(1 << 14):
            handle.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())


def shuffle(entries, count, source):
    if not entries:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(entries) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split()


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if fields == COLUMNS:
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="rtl/hdo.f")
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--count", type=int, default=30, help="rows the table should hold")
    parser.add_argument(
        "--add", action="store_true", help="top up an existing table to --count rows"
    )
    parser.add_argument("--dry-run", action="store_true", help="note that the draw is a trial")
    parser.add_argument("--seed", default=SEED, help="seed of the line draw")
    parser.add_argument("--prefix", default="m", help="letter of the row ids")
    parser.add_argument(
        "--skip-list", help="a file list whose files are not drawn from (another table's)"
    )
    args = parser.parse_args()

    existing = read_table(args.table)
    if existing and not args.add:
        sys.exit(f"{args.table} exists; rows are only added, with --add")

    taken = {f"{row['file']}:{row['line']}" for row in existing}
    skipped = unit_files(args.skip_list) if args.skip_list else ()
    control, datapath = candidates(unit_files(args.list, skipped))
    control = [entry for entry in control if entry not in taken]
    datapath = [entry for entry in datapath if entry not in taken]

    with tempfile.TemporaryDirectory() as folder:
        source = os.path.join(folder, "random.bin")
        random_source(source, args.seed)
        # Half of the whole table is control logic, counting the rows it has
        half = args.count // 2
        have_control = sum(1 for row in existing if row["kind"] == "control")
        need_control = max(0, half - have_control)
        need_datapath = max(0, args.count - half - (len(existing) - have_control))
        drawn = [(entry, "control") for entry in shuffle(control, need_control, source)]
        drawn += [(entry, "datapath") for entry in shuffle(datapath, need_datapath, source)]

    next_id = 1 + max((int(row["id"][len(args.prefix):]) for row in existing), default=0)
    new_rows = []
    for entry, kind in drawn:
        path, number = entry.rsplit(":", 1)
        with open(path) as handle:
            code = code_of(handle.readlines()[int(number) - 1])
        operator, new = mutate(code, next_id)
        new_rows.append(
            {
                "id": f"{args.prefix}{next_id:02d}",
                "file": path,
                "line": number,
                "old": code,
                "new": new,
                "test": TESTS.get(path, DEFAULT_TEST),
                "kind": kind,
                "operator": operator,
            }
        )
        next_id += 1

    os.makedirs(os.path.dirname(os.path.abspath(args.table)), exist_ok=True)
    write_header = not os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if write_header:
            handle.write(
                "# Mutant table, generated by dv/mutants/draw.py. Every row is a deliberate\n"
                "# test bug: dv/mutants/run.sh applies it to a copy of the tree in the build\n"
                "# folder and runs the named test, which must fail. The design itself never\n"
                "# carries a mutant. Rows are only added, and a row leaves only when it no\n"
                "# longer builds or its line is gone.\n"
            )
            handle.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")

    for row in new_rows:
        print(f"{row['id']}  {row['kind']:8}  {row['operator']:20}  {row['file']}:{row['line']}")
    control_count = sum(1 for row in new_rows if row["kind"] == "control")
    print(f"{len(new_rows)} rows added to {args.table}, {control_count} in control logic")
    if args.dry_run:
        print("dry run: this table is a trial and is not the committed draw")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env bash
# Mutant draw into mutants.tsv
# Usage: draw.sh [COUNT]
# FILELIST names the block's file list (rtl/akb_ec.f by default), SKIP a
# pattern of its entries left out of the draw, and SEED_NAME the name that
# seeds the draw of that block.
set -euo pipefail

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
count=${1:-30}
top_test=${TOP_TEST:-tb/mix_420_8bit}
filelist=${FILELIST:-rtl/akb_ec.f}
skip=${SKIP:-}
seed_name=${SEED_NAME:-akebia-ec-mutants}
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# A table that exists is never rewritten. A later draw only adds rows, on
# lines not drawn before, and its seed counts the rows already there, so every
# draw can be repeated.
existing=0
[[ -f $table ]] && existing=$(awk -F'\t' '!/^#/ && $1 != "id" && NF >= 8' "$table" | wc -l)
seed="$seed_name-$existing"

# a reproducible byte stream for shuf
random_source() {
  openssl enc -aes-256-ctr -pass "pass:$seed-$1" -nosalt < /dev/zero 2> /dev/null
}

# fault operators, tried in this order; apply() returns the text unchanged
# where an operator does not fit the line
operators='
function first(text, pattern, replacement) {
  if (match(text, pattern))
    return substr(text, 1, RSTART - 1) replacement substr(text, RSTART + RLENGTH)
  return text
}
function number_at(text, pattern, delta,   start, found, offset, value) {
  if (!match(text, pattern)) return text
  start = RSTART
  found = substr(text, RSTART, RLENGTH)
  offset = index(found, "\047d")
  if (offset) {
    match(substr(found, offset + 2), "^[0-9]+")
    RSTART += offset + 1
  } else {
    match(found, "[0-9]+")
  }
  value = substr(found, RSTART, RLENGTH) + 0
  if (value + delta < 0) return text
  return substr(text, 1, start + RSTART - 2) (value + delta) substr(text, start + RSTART - 1 + RLENGTH)
}
function apply(op, text,   value, head, sized, plain) {
  sized = "[0-9]+\047d[0-9]+"
  plain = "[-+*<>=,(:?] [0-9]+[,;) ]"
  if (op == "eq_to_ne") return first(text, " == ", " != ")
  if (op == "ne_to_eq") return first(text, " != ", " == ")
  if (op == "and_to_or") return first(text, " && ", " || ")
  if (op == "or_to_and") return first(text, " [|][|] ", " && ")
  if (op == "invert_condition") {
    if (!match(text, "if [(].*[)]( begin)?$")) return text
    head = substr(text, 1, RSTART - 1)
    value = substr(text, RSTART + 4)
    sub("[)]( begin)?$", "", value)
    return head "if (!(" value "))" (text ~ / begin$/ ? " begin" : "")
  }
  if (op == "constant_plus_one" || op == "constant_minus_one") {
    value = (op == "constant_plus_one") ? 1 : -1
    if (text ~ sized) return number_at(text, sized, value)
    return number_at(text, plain, value)
  }
  if (op == "swap_bit_index") {
    if (!match(text, "[[][0-9]+[]]")) return text
    value = substr(text, RSTART + 1, RLENGTH - 2) + 0
    value = (value % 2 == 0) ? value + 1 : value - 1
    return substr(text, 1, RSTART) value substr(text, RSTART + RLENGTH - 1)
  }
  if (op == "drop_term") {
    if (!match(text, " [-+|&^] [A-Za-z_][A-Za-z0-9_.]*([[][^]]*[]])?")) return text
    if (substr(text, RSTART + RLENGTH, 1) ~ /[(\[\047]/) return text
    return substr(text, 1, RSTART - 1) substr(text, RSTART + RLENGTH)
  }
  if (op == "flip_constant_bit") {
    if (text ~ /1\047b1/) return first(text, "1\047b1", "1\047b0")
    return first(text, "1\047b0", "1\047b1")
  }
  if (op == "relax_compare") {
    if (text ~ / < /) return first(text, " < ", " <= ")
    if (text ~ / > /) return first(text, " > ", " >= ")
    return first(text, " >= ", " > ")
  }
  if (op == "drop_negation") {
    if (!match(text, "[!~][A-Za-z_(]")) return text
    return substr(text, 1, RSTART - 1) substr(text, RSTART + 1)
  }
  return text
}
BEGIN {
  split("eq_to_ne ne_to_eq and_to_or or_to_and invert_condition constant_plus_one " \
        "constant_minus_one swap_bit_index drop_term flip_constant_bit relax_compare " \
        "drop_negation", ops, " ")
}
'

# A file whose name extends another's by _part, such as akb_cavlc_scan.sv
# beside akb_cavlc.sv, belongs to that unit.
mapfile -t entries < <(grep -v -e '^[+-]' -e '^//' -e '^[[:space:]]*$' "$root/$filelist" |
  { if [[ -n $skip ]]; then grep -v -e "$skip"; else cat; fi; })
names=()
for entry in "${entries[@]}"; do
  name=$(basename "$entry" .sv)
  names+=("${name#akb_}")
done
# The block's top (akb_rc.sv for akb_rc.f) is a unit of its own and takes no
# other file.
top_name=$(basename "$filelist" .f)
top_name=${top_name#akb_}
unit_of() {
  local unit=$1 name
  for name in "${names[@]}"; do
    [[ $name != "$top_name" && $1 == "${name}_"* && ${#name} -lt ${#unit} ]] && unit=$name
  done
  echo "$unit"
}

# candidate lines of each unit, which also give its size
for entry in "${entries[@]}"; do
  file=rtl/$entry
  name=$(basename "$entry" .sv)
  unit=$(unit_of "${name#akb_}")
  awk -v unit="$unit" -v file="$file" "$operators"'
    /\/\*/ { in_comment = 1 }
    in_comment { if (/\*\//) in_comment = 0; next }
    /^[[:space:]]*`/ { depth = 0 }
    /^[[:space:]]*`/ || depth > 0 {
      depth += gsub(/\(/, "(") - gsub(/\)/, ")")
      next
    }
    /typedef enum/ { in_enum = 1 }
    in_enum { if (/}/) in_enum = 0; next }
    /\/\/|[\t\\$]|\|->|\|=>|assert|property|cover|genvar|: g_/ { next }
    /^[[:space:]]*(module|import|input|output|inout|parameter|localparam|typedef|function|package|logic|wire|bit|int)[[:space:](]/ { next }
    !/=|\? |if \(|case \(|^[[:space:]]*\./ { next }
    {
      kind = "data"
      lhs = $0
      sub(/(<=| = ).*/, "", lhs)
      if ($0 ~ /if \(|case \(|\? |==|!=|&&|\|\||!/ || lhs ~ /valid|ready|state|busy|last|first|start|done|_en|enable|abort|err|stall|sel|req|ack|flush|full|empty|pending|idle|load|clear|commit|release/)
        kind = "control"
      list = ""
      for (i = 1; i in ops; i++)
        if (apply(ops[i], $0) != $0) list = list (list == "" ? "" : ",") ops[i]
      if (list != "") { print unit "\t" file "\t" NR "\t" kind "\t" list; lines++ }
    }
    END { print unit "\t" lines + 0 > "/dev/stderr" }
  ' "$root/$file" 2>> "$work/sizes" >> "$work/candidates"
done

# lines drawn before stay out
if [[ -f $table ]]; then
  awk -F'\t' 'NR == FNR { if (!/^#/ && $1 != "id") used[$3 ":" $4] = 1; next }
    !(($2 ":" $3) in used)' "$table" "$work/candidates" > "$work/fresh"
  mv "$work/fresh" "$work/candidates"
fi

# shares of COUNT by the number of candidate lines, largest remainder first,
# then half of each on control lines
awk -F'\t' -v count="$count" '
  !($1 in index_of) { index_of[$1] = ++units; unit[units] = $1 }
  { size[index_of[$1]] += $2; total += $2 }
  END {
    for (i = 1; i <= units; i++) {
      exact = count * size[i] / total
      share[i] = int(exact)
      rest[i] = exact - share[i]
      given += share[i]
    }
    while (given < count) {
      best = 0
      for (i = 1; i <= units; i++) if (!best || rest[i] > rest[best]) best = i
      share[best]++; rest[best] = -1; given++
    }
    for (i = 1; i <= units; i++) if (share[i]) print unit[i] "\t" share[i]
  }' "$work/sizes" > "$work/shares"

# units with an odd share take the extra control line in turn
odd_turn=0
: > "$work/drawn"
while IFS=$'\t' read -r unit share; do
  control=$((share / 2))
  if ((share % 2)); then
    control=$((control + odd_turn))
    odd_turn=$((1 - odd_turn))
  fi
  data=$((share - control))
  awk -F'\t' -v unit="$unit" '$1 == unit && $4 == "control"' "$work/candidates" > "$work/control"
  awk -F'\t' -v unit="$unit" '$1 == unit && $4 == "data"' "$work/candidates" > "$work/data"

  # too few lines of one kind are made up from the other
  have_control=$(wc -l < "$work/control")
  have_data=$(wc -l < "$work/data")
  ((control > have_control)) && data=$((data + control - have_control)) && control=$have_control
  ((data > have_data)) && control=$((control + data - have_data)) && data=$have_data
  ((control > have_control)) && control=$have_control

  shuf -n "$control" --random-source=<(random_source "$unit-control") "$work/control" >> "$work/drawn"
  shuf -n "$data" --random-source=<(random_source "$unit-data") "$work/data" >> "$work/drawn"
done < "$work/shares"

# one operator a line, and the row
if [[ ! -f $table ]]; then
  {
    echo "# Deliberate faults for mutation testing. Each row is a test bug that run.sh applies to a copy of the RTL; none is part of the design."
    printf 'id\tunit\tfile\tline\tkind\told\tnew\ttest\n'
  } > "$table"
fi
# the check that runs a unit's mutants: its own testbench where it has one,
# else the top-level test that exercises it most
test_of() {
  local unit=$1 dir
  for dir in "$unit" "${unit#cabac_}"; do
    if [[ -e $root/dv/unit/$dir/run.sh || -e $root/dv/unit/$dir/$dir.mk ]]; then
      echo "unit/$dir"
      return
    fi
  done
  case $unit in
    rc_regs) echo rc/errors ;;
    rc_fb | rc_inflight) echo rc/lost_slices ;;
    rc | rc_*) echo rc/mix ;;
    regs) echo tb/regs ;;
    ingress*) echo tb/error_all ;;
    cabac_* | res_router) echo tb/cabac_mix ;;
    *) echo "$top_test" ;;
  esac
}

# ids go on from the highest one, since removed rows leave gaps
next_id=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > top) top = n } END { print top + 1 }' "$table")
while IFS=$'\t' read -r unit file line kind list; do
  op=$(tr ',' '\n' <<< "$list" | shuf -n 1 --random-source=<(random_source "$file:$line"))
  old=$(sed -n "${line}p" "$root/$file")
  new=$(awk -v op="$op" -v line="$line" "$operators"'NR == line { print apply(op, $0) }' "$root/$file")
  test=$(test_of "$unit")
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$kind" "$old" "$new" "$test" >> "$table"
  echo "M$(printf %02d "$next_id") $unit $file:$line $kind $op"
  next_id=$((next_id + 1))
done < "$work/drawn"

awk -F'\t' 'NR > 2 && !/^#/ { kinds[$5]++ } END { print kinds["control"] + 0 " control and " kinds["data"] + 0 " data rows in the table" }' "$table"

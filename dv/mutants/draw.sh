#!/usr/bin/env bash
# usage: dv/mutants/draw.sh [-n count] [-s seed] [-t test] [-k control|data] unit [file...]
set -euo pipefail
cd "$(dirname "$0")/../.."

table=${MUTANTS_TABLE:-dv/mutants/mutants.tsv}
count=5
seed=1
test_name=
want=
while getopts "n:s:t:k:" option; do
  case $option in
    n) count=$OPTARG ;;
    s) seed=$OPTARG ;;
    t) test_name=$OPTARG ;;
    k) want=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
unit=${1:?usage: draw.sh [-n count] [-s seed] [-t test] [-k control|data] unit [file...]}
shift
# a unit's files are rtl/<unit>/*.sv, or rtl/ery_<unit>.sv and rtl/ery_<unit>_*.sv
if [ $# -gt 0 ]; then
  files=("$@")
elif [ -d "rtl/$unit" ]; then
  files=(rtl/"$unit"/*.sv)
else
  files=($(ls rtl/ery_"$unit".sv rtl/ery_"$unit"_*.sv 2>/dev/null || true))
fi
[ ${#files[@]} -gt 0 ] || { echo "no RTL files for unit $unit"; exit 1; }
if [ -z "$test_name" ]; then
  [ -d "dv/unit/$unit" ] || { echo "unit $unit has no bench of its own, name the test with -t"; exit 1; }
  test_name=$unit
fi

if [ ! -f "$table" ]; then
  printf '# Deliberate test bugs: each row is a one-line fault that its test must catch.\n' > "$table"
  printf 'id\tunit\tfile\tline\tkind\ttest\told\tnew\n' >> "$table"
fi

# Candidate lines hold an operator that the list below can change. Comments,
# declarations, assertions and preprocessor lines are left out.
candidates=$(awk '
  FNR == 1 { depth = 0 }
  # an assertion or cover may run over several lines, up to its closing parenthesis
  depth > 0 || /ERY_ASSERT|ERY_COVER/ {
    line = $0; opened = gsub(/\(/, "", line); closed = gsub(/\)/, "", line)
    depth += opened - closed; if (depth < 0) depth = 0; next
  }
  /^[[:space:]]*(\/\/|`|logic|localparam|parameter|input|output|import|module|package|typedef|function|endfunction|task|endtask)/ { next }
  /begin : g_|for \(/ { next }
  /(==|!=|&&|\|\||[^<]<[^<=]|>=|if \(|1'"'"'b[01]|\+ 1|'"'"'0|'"'"'1|\^)/ { print FILENAME "\t" FNR }
' "${files[@]}")

random_source() {
  openssl enc -aes-256-ctr -pass "pass:$seed" -nosalt -md sha256 < /dev/zero 2> /dev/null
}

last=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
drawn=0
while IFS=$'\t' read -r file line; do
  [ $drawn -lt "$count" ] || break
  if awk -F'\t' -v f="$file" -v l="$line" '$3 == f && $4 == l { found = 1 } END { exit !found }' "$table"; then
    continue
  fi
  old=$(sed -n "${line}p" "$file")
  id=$((last + drawn + 1))

  # operators in a fixed order, the first that applies after a rotation by the row id
  result=$(OLD="$old" ID="$id" WANT="$want" awk 'BEGIN {
    s = ENVIRON["OLD"]
    n = split("eq ne and or lt ge cond one zero fill empty incr xor", ops, " ")
    for (k = 0; k < n; k++) {
      op = ops[(ENVIRON["ID"] + k) % n + 1]
      t = s
      if (op == "eq" && sub(/==/, "!=", t)) kind = "control"
      else if (op == "ne" && sub(/!=/, "==", t)) kind = "control"
      else if (op == "and" && sub(/&&/, "||", t)) kind = "control"
      else if (op == "or" && sub(/\|\|/, "\\&\\&", t)) kind = "control"
      else if (op == "lt" && match(t, /[^<]<[^<=]/)) { t = substr(t, 1, RSTART) "<=" substr(t, RSTART + 2); kind = "control" }
      else if (op == "ge" && sub(/>=/, ">", t)) kind = "control"
      else if (op == "cond" && match(t, /if \(.*\) *begin *$/)) { sub(/if \(/, "if (!(", t); sub(/\) *begin *$/, ")) begin", t); kind = "control" }
      else if (op == "one" && sub(/1'"'"'b1/, "1'"'"'b0", t)) kind = "data"
      else if (op == "zero" && sub(/1'"'"'b0/, "1'"'"'b1", t)) kind = "data"
      else if (op == "fill" && sub(/'"'"'0/, "'"'"'1", t)) kind = "data"
      else if (op == "empty" && sub(/'"'"'1/, "'"'"'0", t)) kind = "data"
      else if (op == "incr" && match(t, / \+ 1('"'"'b1|[^0-9'"'"'_])/)) { t = substr(t, 1, RSTART - 1) substr(t, RSTART + (substr(t, RSTART + 4, 1) == "'"'"'" ? 7 : 4)); kind = "control" }
      else if (op == "xor" && sub(/\^/, "|", t)) kind = "data"
      else continue
      if (op ~ /^(one|zero|fill|empty)$/ && s ~ /_q[ \t]*<=/) kind = "control"
      if (ENVIRON["WANT"] != "" && kind != ENVIRON["WANT"]) continue
      if (t != s) { print kind "\t" t; exit }
    }
  }')
  [ -n "$result" ] || continue
  kind=${result%%$'\t'*}
  new=${result#*$'\t'}
  printf 'M%03d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$file" "$line" "$kind" "$test_name" "$old" "$new" >> "$table"
  echo "M$(printf %03d $id) $file:$line ($kind)"
  drawn=$((drawn + 1))
done < <(printf '%s\n' "$candidates" | shuf --random-source=<(random_source))

[ $drawn -eq "$count" ] || echo "only $drawn of $count lines could be drawn"

#!/usr/bin/env bash
# usage: dv/mutants/run.sh [--ci | unit...], every row without an argument
set -uo pipefail
cd "$(dirname "$0")/../.."

table=${MUTANTS_TABLE:-dv/mutants/mutants.tsv}
waivers=dv/mutants/waived.txt
proofs=dv/mutants/equivalent.txt
sim=${SIM:-verilator}
jobs=${JOBS:-$(nproc)}
export table waivers proofs sim

if [ "${1:-}" = --ci ]; then
  units=$(grep -v '^#' dv/mutants/ci_units.txt 2>/dev/null | tr '\n' ' ' | xargs || true)
  if [ -z "$units" ]; then
    echo "mutants: no unit is listed in dv/mutants/ci_units.txt yet"
    exit 0
  fi
  set -- $units
fi
[ -f "$table" ] || { echo "mutants: no table at $table"; exit 1; }

# one row: apply it to a copy of the tree, run its test, print one verdict line
run_row() {
  IFS=$'\t' read -r id unit file line kind test old new <<< "$1"
  copy=build/mutants/$id
  rm -rf "$copy"
  if [ "$(sed -n "${line}p" "$file")" != "$old" ]; then
    echo "NOTRUN $id stale: $file:$line no longer holds the drawn text"
    return
  fi
  mkdir -p "$copy"
  cp -r Makefile rtl dv tools "$copy"/

  NEW="$new" awk -v n="$line" 'FNR == n { print ENVIRON["NEW"]; next } { print }' \
    "$file" > "$copy/$file"

  # A top-level test runs at its CI seed, the first one its list gives. Its rows take turns,
  # because a top-level build can need several gigabytes when little of it is cached.
  seed=$(awk -v t="$test" '$1 == t { print $2; exit }' dv/top/tests*.list)
  run=(make -C "$copy" --no-print-directory test-one T="$test" ${seed:+SEED=$seed} SIM="$sim"
    TEST_TIMEOUT=600 JOBS=2)
  [ -f "dv/unit/$test/tb.f" ] || run=(flock build/mutants/top.lock "${run[@]}")
  "${run[@]}" > "$copy/run.log" 2>&1
  result=$(cat "$copy/build/results/$sim/$test".* 2>/dev/null | cut -d' ' -f1 | sort -u | tr '\n' ' ')
  # only the logs of a copy are kept, since its bench build takes hundreds of megabytes
  cp "$copy"/build/sim/*/"$sim"/{build.log,"$test".*.log} "$copy"/ 2>/dev/null
  rm -rf "${copy:?}"/{Makefile,rtl,dv,tools,build}
  case $result in
    *BUILD-FAIL*|*TIMEOUT*|*KNOWN*|"") ;;
    *FAIL*) result=FAIL ;;
    "PASS ") result=PASS ;;
  esac
  case $result in
    FAIL)
      echo "KILLED $id killed by $test ($file:$line, $kind)"
      ;;
    PASS)
      reason=$(awk -v i="$id" '$1 == i { $1 = ""; sub(/^ /, ""); print }' "$waivers" 2>/dev/null)
      proof=$(awk -v i="$id" '$1 == i { $1 = ""; sub(/^ /, ""); print }' "$proofs" 2>/dev/null)
      if [ -n "$reason" ]; then
        echo "WAIVED $id survived, waived: $reason"
      elif [ -n "$proof" ]; then
        echo "EQUIVALENT $id survived, proved equivalent by make mutants-prove: $proof"
      else
        echo "SURVIVED $id $test ($file:$line, $kind)"
      fi
      ;;
    *)
      # a build error or a wall-clock time-out is no kill
      echo "NOTRUN $id did not run: $result, see $copy/run.log"
      ;;
  esac
}
export -f run_row

# rows of top-level tests first, so that the long ones do not come last
rows=$(awk -F'\t' -v units=" $* " '$1 ~ /^M[0-9]+$/ && (units == "  " || index(units, " " $2 " "))' "$table" |
  while IFS= read -r row; do
    test=$(cut -f6 <<< "$row")
    printf '%d\t%s\n' "$([ -f "dv/unit/$test/tb.f" ] && echo 1 || echo 0)" "$row"
  done | sort -s -t$'\t' -k1,1n | cut -f2-)
[ -n "$rows" ] || { echo "mutants: no row for the units named"; exit 1; }
mkdir -p build/mutants
verdicts=$(printf '%s\n' "$rows" | tr '\n' '\0' | xargs -0 -P "$jobs" -I{} bash -c 'run_row "$1"' _ {})
printf '%s\n' "$verdicts" | sed 's/^[A-Z]* //' | sort

killed=$(printf '%s\n' "$verdicts" | grep -c '^KILLED')
survived=$(printf '%s\n' "$verdicts" | grep -c '^SURVIVED')
waived=$(printf '%s\n' "$verdicts" | grep -c '^WAIVED')
equivalent=$(printf '%s\n' "$verdicts" | grep -c '^EQUIVALENT')
broken=$(printf '%s\n' "$verdicts" | grep -c '^NOTRUN')
echo "mutants: $killed killed, $survived survived, $waived waived, $equivalent proved equivalent, $broken not run"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]

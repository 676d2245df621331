#!/usr/bin/env bash
# usage: dv/formal/run.sh [proof...], every dv/formal/*.sby and *.ys without an argument
set -uo pipefail
cd "$(dirname "$0")/../.."

limit=${FORMAL_TIMEOUT:-600}
out=build/formal
mkdir -p "$out"

if [ $# -eq 0 ]; then
  set -- $(ls dv/formal/*.sby dv/formal/*.ys | xargs -n1 basename | sed 's/\.\(sby\|ys\)$//')
fi

# the reason given in the known issues, if the proof is listed there
known_reason() {
  awk -v t="formal_$1" '$1 == t { $1 = ""; sub(/^ /, ""); print }' dv/known_issues.txt 2>/dev/null
}

# one netlist check: its verdict line, then the error and the nets it found
check() {
  proof=$1
  start=$(date +%s)
  timeout "$limit" yosys -s "dv/formal/$proof.ys" > "$out/$proof.log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))

  # The script counts the cells it checks, and a check of none would pass anything.
  checked=$(awk '/^[0-9]+ objects\.$/ { print $1; exit }' "$out/$proof.log")
  if [ "$rc" -eq 124 ]; then
    result=TIMEOUT
  elif [ "${checked:-0}" -eq 0 ]; then
    result=NOASSERT
  elif [ "$rc" -eq 0 ]; then
    result=PASS
  else
    result=FAIL
  fi

  reason=$(known_reason "$proof")
  [ -n "$reason" ] && result=KNOWN-$result

  echo "$result formal_$proof (netlist check, ${checked:-0} cells checked, $seconds s)${reason:+: $reason}"
  if [ "$result" != PASS ] && [ "$result" != KNOWN-PASS ]; then
    grep -E '^ERROR|^[A-Za-z_0-9]+/[^ ]*$' "$out/$proof.log" | head -n 16
  fi
}

# one proof: its verdict line, then any error lines of a proof that did not pass
prove() {
  proof=$1
  if [ -f "dv/formal/$proof.ys" ]; then
    check "$proof"
    return
  fi
  script=dv/formal/$proof.sby
  if [ ! -f "$script" ]; then
    echo "FAIL formal_$proof: no $script"
    return
  fi

  mode=$(awk '$1 == "mode" { print $2 }' "$script")
  depth=$(awk '$1 == "depth" { print $2 }' "$script")
  engine=$(awk '/^\[engines\]/ { getline; print; exit }' "$script")
  case "$mode" in
    bmc) scope="bounded, depth $depth" ;;
    prove) scope="unbounded, $engine${depth:+, induction depth $depth}" ;;
    cover) scope="cover, depth $depth" ;;
    *) scope="mode $mode" ;;
  esac
  kind=assert
  label=assertions
  if [ "$mode" = cover ]; then
    kind=cover
    label="cover points"
  fi

  start=$(date +%s)
  timeout "$limit" sby -f -d "$out/$proof" "$script" > "$out/$proof.log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))

  # A model without assertions would pass anything, so the property module must be bound.
  asserts=$(grep -c "cell \\\$$kind" "$out/$proof/model/design_prep.il" 2>/dev/null)
  if [ "$rc" -eq 124 ]; then
    result=TIMEOUT
  elif [ "${asserts:-0}" -eq 0 ]; then
    result=NOASSERT
  elif [ "$rc" -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$out/$proof.log"; then
    result=PASS
  else
    result=FAIL
  fi

  reason=$(known_reason "$proof")
  [ -n "$reason" ] && result=KNOWN-$result

  echo "$result formal_$proof ($scope, ${asserts:-0} $label, $seconds s)${reason:+: $reason}"
  if [ "$result" != PASS ] && [ "$result" != KNOWN-PASS ]; then
    grep -E 'failed assertion|ERROR|error:' "$out/$proof.log" | head -n 5
  fi
}
export -f known_reason check prove
export out limit

# The proofs run side by side, longest first as listed in proof_order.txt, and their verdicts
# are printed in the order given.
jobs=${FORMAL_JOBS:-$(nproc)}
order=dv/formal/proof_order.txt
for proof in "$@"; do
  rm -f "$out/$proof.verdict"
done
for proof in "$@"; do
  printf '%d %s\n' "$(awk -v p="$proof" '$1 == p { print NR; exit }' "$order" 2>/dev/null)" "$proof"
done | sort -s -n -k1,1 | cut -d' ' -f2 | xargs -P "$jobs" -I{} bash -c 'prove "$1" > "$out/$1.verdict"' _ {}

failed=0
for proof in "$@"; do
  if [ -s "$out/$proof.verdict" ]; then
    cat "$out/$proof.verdict"
  else
    echo "FAIL formal_$proof: no verdict"
  fi
  case $(head -c 8 "$out/$proof.verdict" 2>/dev/null) in
    "PASS "*|KNOWN-*) ;;
    *) failed=1 ;;
  esac
done

exit "$failed"

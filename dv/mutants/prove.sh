#!/usr/bin/env bash
# usage: dv/mutants/prove.sh id...
# Proves a planted fault equivalent to the design with eqy. dv/mutants/prove/<id>.eqy
# holds the proof: @read@ stands for reading the original (gold) or mutated (gate) tree, and
# a line "@reduce NAME FROM TO" sets a constant of rtl/ery_pkg.sv to a smaller value in both.
set -euo pipefail
cd "$(dirname "$0")/../.."

table=${MUTANTS_TABLE:-dv/mutants/mutants.tsv}
status=0
for id in "$@"; do
  spec=dv/mutants/prove/$id.eqy
  [ -f "$spec" ] || { echo "FAIL $id: no proof in $spec"; status=1; continue; }
  IFS=$'\t' read -r _ unit file line kind test old new < <(awk -F'\t' -v i="$id" '$1 == i' "$table")
  if [ "$(sed -n "${line}p" "$file")" != "$old" ]; then
    echo "FAIL $id: $file:$line no longer holds the drawn text"
    status=1
    continue
  fi

  dir=build/prove/$id
  rm -rf "$dir"
  mkdir -p "$dir/gold" "$dir/gate" "$dir/stubs"
  cp -r rtl "$dir/gold/"
  cp -r rtl "$dir/gate/"
  NEW="$new" awk -v n="$line" 'FNR == n { print ENVIRON["NEW"]; next } { print }' \
    "$file" > "$dir/gate/$file"

  reduced=ok
  while read -r _ name from to; do
    for side in gold gate; do
      pkg=$dir/$side/rtl/ery_pkg.sv
      if ! grep -q "localparam int unsigned $name = $from;" "$pkg"; then
        echo "FAIL $id: $name = $from not found in rtl/ery_pkg.sv"
        reduced=failed
        break 2
      fi
      sed -i "s/\(localparam int unsigned $name = \)$from;/\1$to;/" "$pkg"
    done
  done < <(grep '^@reduce ' "$spec")
  if [ $reduced != ok ]; then
    status=1
    continue
  fi

  # the macros are black boxes, compared at their pins
  for macro in rtl/lib/sram/RM_IHPSG13_*.sv; do
    awk 'BEGIN { print "(* blackbox *)" } { print } /^\);/ { print "endmodule"; exit }' \
      "$macro" > "$dir/stubs/$(basename "$macro")"
  done
  top=$(awk '$1 == "prep" && $2 == "-top" { print $3; exit }' "$spec")
  sources=$(grep -v '^+incdir' rtl/ery_top.f | tr '\n' ' ')
  stubs=$(cd "$dir" && ls stubs/*.sv | tr '\n' ' ')
  for side in gold gate; do
    read_line="read_slang -D SYNTHESIS -I $side/rtl $(printf "$side/%s " $sources)$stubs--top $top"
    printf '%s\n' "$read_line" > "$dir/$side.read"
  done
  awk -v gold="$(cat "$dir/gold.read")" -v gate="$(cat "$dir/gate.read")" '
    /^\[/ { section = $0 }
    /^@read@$/ { print (section == "[gold]" ? gold : gate); next }
    /^@reduce / { next }
    { print }' "$spec" > "$dir/proof.eqy"

  if (cd "$dir" && timeout 3600 eqy -f proof.eqy > eqy.log 2>&1) && grep -q 'DONE (PASS' "$dir/eqy.log"; then
    echo "PROVED $id equivalent ($file:$line)"
  else
    echo "FAIL $id: no proof, see $dir/eqy.log"
    status=1
  fi
done
exit $status

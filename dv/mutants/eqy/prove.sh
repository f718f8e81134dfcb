#!/bin/bash
# usage: dv/mutants/eqy/prove.sh [--reject] m32
# --reject applies the real fault of <id>.reject instead of the mutant, and passes
# only when eqy finds the two designs not equivalent
set -u

reject=0
if [ "${1:-}" = --reject ]; then
  reject=1
  shift
fi

root=$(cd "$(dirname "$0")/../../.." && pwd)
table="$root/dv/mutants/mutants.tsv"
build=${BUILD:-build}
case "$build" in
  /*) ;;
  *) build="$root/$build" ;;
esac

if [ $# -eq 0 ]; then
  echo "usage: $0 <id>..." >&2
  exit 2
fi

status=0
for id in "$@"; do
  config="$root/dv/mutants/eqy/$id.eqy"
  row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
  if [ $reject -eq 1 ]; then
    row=$(grep -v '^#' "$root/dv/mutants/eqy/$id.reject" 2> /dev/null | head -1)
  fi
  if [ ! -f "$config" ] || [ -z "$row" ]; then
    echo "$id: no table row, no $id.reject or no $id.eqy" >&2
    status=1
    continue
  fi
  file=$(printf '%s\n' "$row" | cut -f3)
  line=$(printf '%s\n' "$row" | cut -f4)
  old=$(printf '%s\n' "$row" | cut -f6)
  new=$(printf '%s\n' "$row" | cut -f7)

  dir="$build/mutants-eqy/$id"
  [ $reject -eq 1 ] && dir="$dir-reject"
  rm -rf "$dir"
  mkdir -p "$dir/gold" "$dir/gate"
  cp -r "$root/rtl" "$dir/gold/rtl"
  cp -r "$root/rtl" "$dir/gate/rtl"
  # proof wrappers and the formal stubs, read by both designs
  cp -r "$root/dv/formal" "$dir/formal"
  for wrapper in "$root"/dv/mutants/eqy/*.v; do
    [ -f "$wrapper" ] && cp "$wrapper" "$dir/"
  done

  # compare with whitespace removed, then keep the indentation of the line
  target="$dir/gate/$file"
  current=$(sed -n "${line}p" "$target")
  if [ "$(printf '%s' "$current" | tr -d ' \t')" != "$(printf '%s' "$old" | tr -d ' \t')" ]; then
    echo "$id: line gone, $file:$line holds: $current" >&2
    status=1
    continue
  fi
  indent=${current%%[![:space:]]*}
  NEW_LINE="$indent$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW_LINE"]; next } { print }' \
    "$dir/gold/$file" > "$target"
  if cmp -s "$dir/gold/$file" "$target"; then
    echo "$id: the new text leaves $file unchanged" >&2
    status=1
    continue
  fi

  cp "$config" "$dir/$id.eqy"
  start=$(date +%s)
  (cd "$dir" && eqy -f -j "${EQY_JOBS:-$(nproc)}" -d work "$id.eqy") > "$dir/eqy.log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))
  result=$(grep -E 'DONE \(' "$dir/eqy.log" | tail -1)
  if [ $reject -eq 1 ]; then
    # only a counterexample counts as a rejection, never a crash or an undecided strategy: one
    # of PDR, or one of the bounded SAT strategy on a partition without state, where it is exact
    combinational=0
    for partition in $(sed -n "s/.*Could not prove equivalence of partition '\([^']*\)' using strategy 'sat': partitions not equivalent.*/\1/p" "$dir/eqy.log"); do
      netlist="$dir/work/partitions/$partition.il"
      if [ -f "$netlist" ] && ! grep -Eq 'cell \$(s|a|)dff|cell \$(s|a|)dffe|cell \$sdffc?e|cell \$(dlatch|mem)' "$netlist"; then
        combinational=1
      fi
    done
    if [ $rc -ne 0 ] && { grep -q "using strategy 'pdr': partitions not equivalent" "$dir/eqy.log" || [ $combinational -eq 1 ]; }; then
      echo "$id: real fault rejected, ${seconds} s: $(grep -E 'Failed to prove equivalence of partition' "$dir/eqy.log" | head -1)"
    else
      echo "$id: real fault not rejected (rc $rc), ${seconds} s: ${result:-no result}" >&2
      status=1
    fi
    continue
  fi
  if [ $rc -eq 0 ] && [ -f "$dir/work/PASS" ] && grep -q 'Successfully proved designs equivalent' "$dir/eqy.log"; then
    echo "$id: equivalent, ${seconds} s: $result"
  else
    echo "$id: not proved (rc $rc), ${seconds} s: ${result:-no result}" >&2
    grep -E 'Failed to prove|ERROR' "$dir/eqy.log" | head -20 >&2
    status=1
  fi
done
exit $status

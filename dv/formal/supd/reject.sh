#!/bin/bash
# usage: dv/formal/supd/reject.sh
# Applies the deliberate test bug of lost_toggle.reject to a copy of the tree and passes only
# when the flip bank proof finds a counterexample.
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD:-build}
case "$build" in
  /*) ;;
  *) build="$root/$build" ;;
esac
timeout_s=${SUPD_FORMAL_TIMEOUT:-900}

dir="$build/formal/supd-reject"
rm -rf "$dir"
mkdir -p "$dir"
cp -r "$root/rtl" "$dir/rtl"
mkdir -p "$dir/dv/formal"
cp -r "$root/dv/formal/supd" "$dir/dv/formal/supd"

row=$(grep -v '^#' "$root/dv/formal/supd/lost_toggle.reject" | head -1)
file=$(printf '%s\n' "$row" | cut -f1)
line=$(printf '%s\n' "$row" | cut -f2)
old=$(printf '%s\n' "$row" | cut -f3)
new=$(printf '%s\n' "$row" | cut -f4)
target="$dir/$file"
current=$(sed -n "${line}p" "$target")
if [ "$(printf '%s' "$current" | tr -d ' \t')" != "$(printf '%s' "$old" | tr -d ' \t')" ]; then
  echo "reject: line gone, $file:$line holds: $current" >&2
  exit 1
fi
NEW="$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW"]; next } { print }' "$target" > "$target.new"
mv "$target.new" "$target"
if cmp -s "$target" "$root/$file"; then
  echo "reject: the bug did not change $file" >&2
  exit 1
fi

cd "$dir" || exit 1
timeout "$timeout_s" sby -f dv/formal/supd/supd.sby -d "$dir/flipbank" flipbank > "$dir/flipbank.log" 2>&1
if grep -q "DONE (FAIL" "$dir/flipbank.log"; then
  grep "Assert failed\|failed assertion" "$dir/flipbank.log" | head -3
  echo "reject: flipbank finds the lost toggle"
  exit 0
fi
echo "reject: flipbank did not find the lost toggle (see $dir/flipbank.log)" >&2
exit 1

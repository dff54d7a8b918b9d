#!/bin/sh
# runs each deliberate test bug of faults.tsv on its own copy of the RTL and passes only if every
# faulted proof fails (FORMAL_OUT work folder, FORMAL_LIMIT seconds per proof)

root=$(cd "$(dirname "$0")/.." && pwd)
out=${FORMAL_OUT:-$root/build/formal-faults}
limit=${FORMAL_LIMIT:-1800}
mkdir -p "$out" && out=$(cd "$out" && pwd)
table=$root/formal/faults.tsv
names=${*:-$(grep -v '^#' "$table" | cut -f 1)}
summary=$out/summary.txt
: > "$summary"
missed=0

for name in $names; do
  row=$(grep -v '^#' "$table" | awk -F '\t' -v n="$name" '$1 == n')
  [ -n "$row" ] || { echo "faults: no fault $name"; exit 1; }
  file=$(echo "$row" | cut -f 2)
  old=$(echo "$row" | cut -f 3)
  new=$(echo "$row" | cut -f 4)
  proof=$(echo "$row" | cut -f 5)

  # copy of the tree with the fault applied to one line
  work=$out/$name
  rm -rf "$work"
  mkdir -p "$work"
  cp -r "$root/rtl" "$root/formal" "$work/"
  if [ "$(grep -c -F -- "$old" "$work/rtl/$file")" != 1 ]; then
    echo "faults: $name does not match exactly one line of rtl/$file"
    exit 1
  fi
  OLD="$old" NEW="$new" perl -pi -e 's/\Q$ENV{OLD}\E/$ENV{NEW}/' "$work/rtl/$file"
  diff -u "$root/rtl/$file" "$work/rtl/$file" > "$work/fault.diff"

  FORMAL_OUT=$work/run FORMAL_LIMIT=$limit "$work/formal/run.sh" --one "$proof" > /dev/null
  result=$(cat "$work/run/$(echo "$proof" | tr : _).result")
  status=$(echo "$result" | awk '{print $1}')
  seconds=$(echo "$result" | awk '{print $3}')
  cycle=$(sed -n 's/.*was asserted in frame \([0-9]*\).*/\1/p' "$work/run/$(echo "$proof" | tr : _)/logfile.txt" |
    head -n 1)
  printf '%-14s %-22s %-6s %5s s  cycle %s\n' "$name" "$proof" "$status" "$seconds" "${cycle:--}" >> "$summary"
  [ "$status" = FAIL ] || missed=1
done

cat "$summary"
if [ $missed -ne 0 ]; then
  echo "faults: a faulted proof did not fail, see $summary"
  exit 1
fi
echo "faults: every faulted proof failed"

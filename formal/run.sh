#!/bin/sh
# runs every proof in this folder and fails unless each one ends PASS
# usage: formal/run.sh [proof ...]   (a proof is fl_<unit> or fl_<unit>:<task>)

root=$(cd "$(dirname "$0")/.." && pwd)
out=${FORMAL_OUT:-$root/build/formal}
limit=${FORMAL_LIMIT:-330}
mkdir -p "$out"
cd "$root/formal" || exit 1

# proofs: one per sby file, or one per task where the file has tasks
list_proofs() {
  for file in fl_*.sby; do
    name=${file%.sby}
    tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^ *$/d;p}' "$file")
    if [ -z "$tasks" ]; then
      echo "$name"
    else
      for task in $tasks; do echo "$name:$task"; done
    fi
  done
}

proofs=${*:-$(list_proofs)}
summary=$out/summary.txt
: > "$summary"
failed=0

for proof in $proofs; do
  name=${proof%%:*}
  task=
  [ "$name" != "$proof" ] && task=${proof#*:}
  dir=$out/${name}${task:+_$task}
  start=$(date +%s)
  timeout "$limit" sby -f -d "$dir" "$name.sby" $task > "$dir.log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))
  status=$(cat "$dir/status" 2>/dev/null | awk '{print $1}')
  [ $rc -eq 124 ] && status=TIMEOUT
  [ -z "$status" ] && status=ERROR
  engine=$(sed -n '/^\[engines\]/,/^\[/p' "$name.sby" | grep -v '^\[' | grep -v '^ *$' |
    sed -n "s/^${task:+$task: }//p" | grep -v ':' | head -n 1)
  depth=$(sed -n 's/^depth *//p' "$name.sby")
  case $engine in
    smtbmc*) method="k-induction, depth $depth" ;;
    *) method=$engine ;;
  esac
  line=$(printf '%-8s %-20s %5d s  %-26s %s' "$status" "$proof" "$seconds" "$method" "$dir.log")
  echo "$line" | tee -a "$summary"
  [ "$status" = PASS ] || failed=1
done

if [ $failed -ne 0 ]; then
  echo "formal: some proofs did not pass, see $summary"
  exit 1
fi
echo "formal: every proof passed"

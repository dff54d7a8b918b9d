#!/bin/sh
# runs every proof in this folder, side by side, and fails unless each one ends PASS (REACHED
# for a reach task)
# usage: formal/run.sh [proof ...]   (a proof is <file> or <file>:<task>, by default those of fl_*.sby)
#        formal/run.sh --file file.sby ...  (every proof of the files)
# FORMAL_OUT work folder, FORMAL_JOBS proofs at once (all cores), FORMAL_LIMIT seconds per proof

root=$(cd "$(dirname "$0")/.." && pwd)
out=${FORMAL_OUT:-$root/build/formal}
limit=${FORMAL_LIMIT:-1800}
jobs=${FORMAL_JOBS:-$(nproc)}
mkdir -p "$out" && out=$(cd "$out" && pwd)
cd "$root/formal" || exit 1

# proofs: one per sby file, or one per task where the file has tasks (the first word of a
# task line, the others being tags); the slice proofs take longest, so they start first
list_proofs() {
  files=${*:-fl_slice.sby $(ls fl_*.sby | grep -v '^fl_slice\.sby$')}
  for file in $files; do
    [ -f "$file" ] || continue
    name=${file%.sby}
    tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^ *$/d;p}' "$file" | awk '{print $1}')
    if [ -z "$tasks" ]; then
      echo "$name"
    else
      for task in $tasks; do echo "$name:$task"; done
    fi
  done
}

# value of a per-task option or engine line: "task: value" first, then "tag: value" for a tag of
# the task, then "~other: value", then a line without a task
task_line() {
  section=$1 key=$2 file=$3 task=$4
  sed -n "/^\[$section\]/,/^\[/p" "$file" | grep -v '^\[' | grep -v '^ *$' > "$out/.lines.$$"
  line=
  [ -n "$task" ] && line=$(sed -n "s/^$task: *$key//p" "$out/.lines.$$" | head -n 1)
  if [ -z "$line" ] && [ -n "$task" ]; then
    for tag in $(sed -n '/^\[tasks\]/,/^\[/p' "$file" | awk -v t="$task" '$1 == t {$1 = ""; print}'); do
      [ -z "$line" ] && line=$(sed -n "s/^$tag: *$key//p" "$out/.lines.$$" | head -n 1)
    done
  fi
  [ -z "$line" ] && [ -n "$task" ] &&
    line=$(grep '^~' "$out/.lines.$$" | grep -v "^~$task:" | sed -n "s/^~[a-z_]*: *$key//p" | head -n 1)
  [ -z "$line" ] && line=$(grep -v '^~*[a-z_]*:' "$out/.lines.$$" | sed -n "s/^$key//p" | head -n 1)
  rm -f "$out/.lines.$$"
  echo "$line" | sed 's/^ *//'
}

run_one() {
  proof=$1
  name=${proof%%:*}
  task=
  [ "$name" != "$proof" ] && task=${proof#*:}
  dir=$out/${name}${task:+_$task}
  start=$(date +%s)
  timeout "$limit" sby -f -d "$dir" "$name.sby" $task > "$dir.log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))
  status=$(awk '{print $1}' "$dir/status" 2> /dev/null)
  [ $rc -eq 124 ] && status=TIMEOUT
  [ -z "$status" ] && status=ERROR
  engine=$(task_line engines '' "$name.sby" "$task")
  mode=$(task_line options 'mode ' "$name.sby" "$task")
  depth=$(task_line options 'depth ' "$name.sby" "$task")
  expect=$(task_line options 'expect ' "$name.sby" "$task")

  # a reach task asserts that its event never occurs, so only a counterexample within the depth
  # counts, and its frame is the first cycle of the event
  if [ "$expect" = fail ]; then
    case $status in
      FAIL) status=REACHED ;;
      PASS) status=UNREACHED ;;
    esac
    frame=$(sed -n 's/.*was asserted in frame \([0-9]*\).*/\1/p' "$dir/logfile.txt" 2> /dev/null | head -n 1)
    mode=reach
    depth="$depth${frame:+, cycle $frame}"
  fi
  case $mode:$engine in
    bmc:*) method="BMC, depth $depth" ;;
    cover:*) method="cover, depth $depth" ;;
    reach:*) method="reach, depth $depth" ;;
    *:smtbmc*) method="k-induction, depth $depth" ;;
    *) method=$engine ;;
  esac
  printf '%-8s %-20s %5d s  %-26s %s\n' "$status" "$proof" "$seconds" "$method" "$dir.log" > "$dir.result"
  cat "$dir.result"
}

if [ "$1" = --file ]; then
  shift
  for file; do
    [ -f "$file" ] || { echo "formal: no proof file $file"; exit 1; }
  done
  set -- $(list_proofs "$@")
fi

if [ "$1" = --one ]; then
  run_one "$2"
  exit 0
fi

proofs=${*:-$(list_proofs)}
summary=$out/summary.txt
: > "$summary"
failed=0

for proof in $proofs; do
  name=${proof%%:*}
  task=
  [ "$name" != "$proof" ] && task=${proof#*:}
  rm -f "$out/${name}${task:+_$task}.result"
done
printf '%s\n' $proofs | FORMAL_OUT=$out FORMAL_LIMIT=$limit xargs -n 1 -P "$jobs" "$root/formal/run.sh" --one

for proof in $proofs; do
  name=${proof%%:*}
  task=
  [ "$name" != "$proof" ] && task=${proof#*:}
  result=$out/${name}${task:+_$task}.result
  if [ -f "$result" ]; then
    cat "$result" >> "$summary"
    case $(awk '{print $1}' "$result") in
      PASS | REACHED) ;;
      *) failed=1 ;;
    esac
  else
    printf '%-8s %-20s\n' ERROR "$proof" >> "$summary"
    failed=1
  fi
done

echo "summary:"
cat "$summary"
if [ $failed -ne 0 ]; then
  echo "formal: some proofs did not pass, see $summary"
  exit 1
fi
echo "formal: every proof passed"

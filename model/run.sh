#!/usr/bin/env bash
# Generates, compiles and runs the Murphi protocol models. Fails on any error
# found, on a compile error, or on a run that passes the time limit.
# usage: model/run.sh [run ...]   (no name runs every model)
# MODEL_THREADS checker threads (0 takes every hardware thread), MODEL_TIME_LIMIT seconds per run
set -euo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
build="${BUILD_DIR:-$here/../build/model}"
limit="${MODEL_TIME_LIMIT:-300}"
threads="${MODEL_THREADS:-0}"
wanted=("$@")
mkdir -p "$build"

command -v rumur >/dev/null || { echo "rumur not found (apt package rumur)" >&2; exit 1; }

# name, source, then sed expressions that set its constants
run_model() {
  local name="$1" source="$2"
  shift 2
  if [ "${#wanted[@]}" -gt 0 ] && ! printf '%s\n' "${wanted[@]}" | grep -qx "$name"; then
    return 0
  fi
  local model="$build/$name.m"
  cp "$source" "$model"
  local expr
  for expr in "$@"; do
    sed -i -E "$expr" "$model"
  done

  rumur --threads "$threads" --output "$build/$name.c" "$model"
  cc -std=gnu11 -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread

  local start end status=0
  start=$(date +%s)
  timeout "$limit" "$build/$name" >"$build/$name.log" 2>&1 || status=$?
  end=$(date +%s)

  local states
  states="$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$build/$name.log" | tail -1 || true)"
  if [ "$status" -eq 124 ]; then
    echo "FAIL $name: over ${limit} s" >&2
    return 1
  fi
  if [ "$status" -ne 0 ] || ! grep -q 'No error found' "$build/$name.log"; then
    echo "FAIL $name (exit $status), see $build/$name.log" >&2
    grep -A2 'error trace for the error' "$build/$name.log" >&2 || true
    return 1
  fi
  echo "PASS $name: $states in $((end - start)) s"
}

run_model line_msg "$here/fl_line_msg.m"
run_model line_msg_maint "$here/fl_line_msg.m" \
  's/^( *NUM_SLOTS:) *2;/\1 1;/' \
  's/^( *MNT_ON:) *false;/\1 true;/'
run_model line_msg_clean "$here/fl_line_msg.m" \
  's/^( *NUM_SLOTS:) *2;/\1 1;/' \
  's/^( *MNT_ON:) *false;/\1 true;/' \
  's/^( *MNT_INVAL:) *true;/\1 false;/'
run_model line_pipe "$here/fl_line_pipe.m"
run_model line_pipe_writes "$here/fl_line_pipe.m" \
  's/^( *MAX_WRITES:) *1;/\1 2;/' \
  's/^( *PROBES:) *true;/\1 false;/' \
  's/^( *TOKENS:) *true;/\1 false;/'
# set-B hits that keep the bank busy, for the forced drain; no liveness pass
run_model line_pipe_drain "$here/fl_line_pipe.m" \
  's/^( *OTHER_SET_HITS:) *false;/\1 true;/' \
  's/^( *PROBES:) *true;/\1 false;/' \
  's/^( *TOKENS:) *true;/\1 false;/' \
  '/^liveness/,$d'
# three lines so that a miss can find the MSHR pool empty; no liveness pass
run_model line_pipe_pool "$here/fl_line_pipe.m" \
  's/^( *NUM_LINES:) *2;/\1 3;/' \
  's/^( *WRITES:) *true;/\1 false;/' \
  's/^( *BANK_SLOTS:) *true;/\1 false;/' \
  's/^( *WB_ROOM:) *true;/\1 false;/' \
  '/^liveness/,$d'
# the second pipe's MSHR candidates; no liveness pass
run_model line_pipe_pipes "$here/fl_line_pipe.m" \
  's/^( *OTHER_PIPE:) *false;/\1 true;/' \
  's/^( *WRITES:) *true;/\1 false;/' \
  '/^liveness/,$d'

#!/usr/bin/env bash
# proves waived mutants equivalent to the design, one equivalence job per waiver
#   prove.sh          every row of mutants/waivers.tsv, each needs mutants/proofs/<id>.eqy
#   prove.sh ID...    only these rows
# MUTANT_WORK ($OUT/mutants, build/mutants without OUT) holds the work folders, PROOF_TIMEOUT
# (900 s) bounds each job and PROOF_JOBS (2) sets how many partitions run at once
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
cd "${root}"

table=mutants/table.tsv
waivers=mutants/waivers.tsv
work="${MUTANT_WORK:-${root}/${OUT:-build}/mutants}/proofs"
timeout="${PROOF_TIMEOUT:-900}"
jobs="${PROOF_JOBS:-2}"

command -v eqy > /dev/null || { echo "mutant proofs: eqy is not installed"; exit 1; }

if [ $# -gt 0 ]; then
  ids="$*"
else
  ids="$(awk -F'\t' '$1 ~ /^m[0-9]+$/ {print $1}' "${waivers}")"
fi
[ -n "${ids}" ] || { echo "mutant proofs: no waived rows"; exit 0; }

failed=0
for id in ${ids}; do
  proof="mutants/proofs/${id}.eqy"
  if [ ! -f "${proof}" ]; then
    echo "${id}: no proof, ${proof} is missing"
    failed=1
    continue
  fi
  IFS=$'\t' read -r _ _ file line old new _ <<< "$(awk -F'\t' -v id="${id}" '$1 == id' "${table}")"
  if [ -z "${file:-}" ]; then
    echo "${id}: not in ${table}"
    failed=1
    continue
  fi

  # gold is the tree as it is, gate the same with the row's fault applied
  dir="${work}/${id}"
  rm -rf "${dir}"
  mkdir -p "${dir}/gold" "${dir}/gate"
  cp -r rtl "${dir}/gold/"
  cp -r rtl "${dir}/gate/"
  at="$(MUTANT_OLD="${old}" awk -v line="${line}" -f mutants/locate.awk "${dir}/gate/${file}")"
  if [ -z "${at}" ]; then
    echo "${id}: line gone, ${file} no longer holds the old text of line ${line}"
    failed=1
    continue
  fi
  MUTANT_LINE="${at}" MUTANT_NEW="${new}" perl -i -pe \
    'if ($. == $ENV{MUTANT_LINE}) { my ($indent) = /^(\s*)/; $_ = $indent . $ENV{MUTANT_NEW} . "\n"; }' \
    "${dir}/gate/${file}"
  cp "${proof}" "${dir}/${id}.eqy"

  # only a run that ends with every partition proved passes
  start=$(date +%s)
  rc=0
  (cd "${dir}" && timeout "${timeout}" eqy -j "${jobs}" -f "${id}.eqy") > "${dir}/eqy.log" 2>&1 || rc=$?
  seconds=$(($(date +%s) - start))
  if [ ${rc} -eq 124 ]; then
    result="FAIL (timeout after ${timeout} s)"
  elif [ ${rc} -ne 0 ]; then
    result="FAIL (exit ${rc})"
  elif ! grep -q 'Successfully proved designs equivalent' "${dir}/eqy.log"; then
    result="FAIL (no equivalence verdict)"
  else
    result=PASS
  fi
  printf '%s: %s, %s line %s, %d s, %s\n' "${id}" "${result}" "${file}" "${at}" "${seconds}" "${dir#"${root}"/}/eqy.log"
  [ "${result}" = PASS ] || failed=1
done

if [ ${failed} -ne 0 ]; then
  echo "mutant proofs: FAILED"
  exit 1
fi
echo "mutant proofs: every waived mutant proved equivalent"

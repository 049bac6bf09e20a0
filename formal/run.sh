#!/usr/bin/env bash
# Usage: formal/run.sh [proof ...]   (default: every folder in formal/)
set -u

ROOT="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
BUILD="${ROOT}/build/formal"
JOBS="${FORMAL_JOBS:-2}"
# yosys-abc can hang on a long TMPDIR
export TMPDIR="${TMPDIR:-/tmp}"

fail() {
  echo "formal: $*" >&2
  echo "FORMAL FAILED"
  exit 1
}

# Tools: a missing one fails the run
for tool in sby yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla; do
  command -v "${tool}" >/dev/null 2>&1 || fail "${tool} not found on PATH"
done

if [ "$#" -gt 0 ]; then
  proofs=("$@")
else
  proofs=()
  for dir in "${ROOT}"/formal/*/; do
    proofs+=("$(basename "${dir}")")
  done
fi
[ "${#proofs[@]}" -gt 0 ] || fail "no proofs found"

mkdir -p "${BUILD}"

# One proof: all tasks of formal/<name>/<name>.sby, log in build/formal/<name>.log
run_proof() {
  local name="$1"
  local dir="${ROOT}/formal/${name}"
  local log="${BUILD}/${name}.log"
  rm -rf "${BUILD:?}/${name}" "${BUILD:?}/${name}"_*
  [ -f "${dir}/${name}.sby" ] || { echo "missing ${dir}/${name}.sby" >"${log}"; return 1; }
  (cd "${dir}" && sby -f -j "${JOBS}" "${name}.sby" --prefix "${BUILD}/${name}") >"${log}" 2>&1
}

for name in "${proofs[@]}"; do
  echo "formal: ${name}"
  run_proof "${name}"
done

# RESULTS
# Every task must report DONE (PASS); a prove task must also name a full proof.
status=0
printf '%-10s %-10s %-7s %-6s %-8s %s\n' proof task mode depth result seconds
for name in "${proofs[@]}"; do
  sbyfile="${ROOT}/formal/${name}/${name}.sby"
  log="${BUILD}/${name}.log"
  if [ ! -f "${sbyfile}" ]; then
    printf '%-10s %-10s %-7s %-6s %-8s %s\n' "${name}" - - - MISSING -
    status=1
    continue
  fi
  tasks=$(awk '/^\[tasks\]/{t=1;next} /^\[/{t=0} t && NF {print $1}' "${sbyfile}")
  [ -n "${tasks}" ] || tasks="-"
  for task in ${tasks}; do
    if [ "${task}" = "-" ]; then
      workdir="${BUILD}/${name}"
    else
      workdir="${BUILD}/${name}_${task}"
    fi
    wlog="${workdir}/logfile.txt"
    mode="?"
    depth="-"
    if [ -f "${workdir}/config.sby" ]; then
      mode=$(awk '$1 == "mode" {print $2}' "${workdir}/config.sby" | tail -n 1)
      depth=$(awk '$1 == "depth" {print $2}' "${workdir}/config.sby" | tail -n 1)
      [ -n "${depth}" ] || depth="-"
    fi
    result="UNPARSED"
    seconds="-"
    if [ -f "${wlog}" ]; then
      done_line=$(grep -E 'DONE \([A-Z]+, rc=[0-9]+\)' "${wlog}" | tail -n 1)
      if [ -n "${done_line}" ]; then
        result=$(echo "${done_line}" | sed -E 's/.*DONE \(([A-Z]+), rc=.*/\1/')
      fi
      seconds=$(sed -n 's/.*Elapsed clock time \[H:MM:SS (secs)\]: .* (\([0-9]*\))$/\1/p' "${wlog}" | tail -n 1)
      [ -n "${seconds}" ] || seconds="-"
      if [ "${result}" = "PASS" ] && [ "${mode}" = "prove" ] &&
        ! grep -qE 'successful proof by k-induction|\(abc pdr\) returned PASS' "${wlog}"; then
        result="UNDECIDED"
      fi
    fi
    printf '%-10s %-10s %-7s %-6s %-8s %s\n' "${name}" "${task}" "${mode}" "${depth}" "${result}" "${seconds}"
    [ "${result}" = "PASS" ] || status=1
  done
done

if [ "${status}" -ne 0 ]; then
  echo "FORMAL FAILED (logs in build/formal)"
  exit 1
fi
echo "FORMAL PASSED"

#!/usr/bin/env bash
# Usage: formal/run.sh [folder ...]   (default: every folder in formal/)
set -u

ROOT="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
BUILD="${ROOT}/build/formal"
JOBS="${FORMAL_JOBS:-2}"
PARALLEL="${FORMAL_PARALLEL:-$(( ($(nproc) + JOBS - 1) / JOBS ))}"
# A proof still running after LIMIT seconds is stopped and fails
LIMIT="${FORMAL_TIME_LIMIT:-2400}"
# yosys-abc can hang on a long TMPDIR
export TMPDIR="${TMPDIR:-/tmp}"

fail() {
  echo "formal: $*" >&2
  echo "FORMAL FAILED"
  exit 1
}

# Tools: a missing one fails the run
for tool in sby yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla timeout nproc; do
  command -v "${tool}" >/dev/null 2>&1 || fail "${tool} not found on PATH"
done

# Every .sby file in every folder of formal/, or the named folders
if [ "$#" -gt 0 ]; then
  folders=("$@")
else
  folders=()
  for dir in "${ROOT}"/formal/*/; do
    folders+=("$(basename "${dir}")")
  done
fi
[ "${#folders[@]}" -gt 0 ] || fail "no proofs found"

proofs=()
for folder in "${folders[@]}"; do
  found=0
  for sbyfile in "${ROOT}/formal/${folder}"/*.sby; do
    [ -f "${sbyfile}" ] || continue
    proofs+=("${folder}/$(basename "${sbyfile}" .sby)")
    found=1
  done
  # a folder without a .sby file fails below
  [ "${found}" -eq 1 ] || proofs+=("${folder}/${folder}")
done

mkdir -p "${BUILD}"

# One proof: all tasks of formal/<folder>/<name>.sby, log in build/formal/<name>.log
run_proof() {
  local folder="${1%%/*}"
  local name="${1##*/}"
  local dir="${ROOT}/formal/${folder}"
  local log="${BUILD}/${name}.log"
  rm -rf "${BUILD:?}/${name}" "${BUILD:?}/${name}"_*
  [ -f "${dir}/${name}.sby" ] || { echo "missing ${dir}/${name}.sby" >"${log}"; return 1; }
  (cd "${dir}" && timeout "${LIMIT}" sby -f -j "${JOBS}" "${name}.sby" --prefix "${BUILD}/${name}") >"${log}" 2>&1
}

# Proofs run side by side, PARALLEL at a time, each with JOBS solver processes
start=$(date +%s)
running=0
for proof in "${proofs[@]}"; do
  if [ "${running}" -ge "${PARALLEL}" ]; then
    wait -n
    running=$((running - 1))
  fi
  echo "formal: ${proof}"
  run_proof "${proof}" &
  running=$((running + 1))
done
wait
echo "formal: all proofs ran in $(($(date +%s) - start)) s"

# RESULTS
# Every task must report DONE (PASS); a prove task must also name a full proof.
status=0
printf '%-10s %-10s %-7s %-6s %-8s %s\n' proof task mode depth result seconds
for proof in "${proofs[@]}"; do
  name="${proof##*/}"
  sbyfile="${ROOT}/formal/${proof}.sby"
  log="${BUILD}/${name}.log"
  if [ ! -f "${sbyfile}" ]; then
    printf '%-10s %-10s %-7s %-6s %-8s %s\n' "${name}" - - - MISSING -
    status=1
    continue
  fi
  # a task line is "name tag ..." or "name name ... : tag ..."
  tasks=$(awk '/^\[tasks\]/{t=1;next} /^\[/{t=0}
    t && NF && $1 !~ /^#/ {
      if (index($0, ":")) { split($0, half, ":"); n = split(half[1], names, " "); for (i = 1; i <= n; i++) print names[i] }
      else print $1
    }' "${sbyfile}")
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

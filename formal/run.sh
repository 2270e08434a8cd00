#!/usr/bin/env bash
# Runs every SymbiYosys job in this folder (all tasks of each) and fails unless all pass.
set -uo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
out="${MXU_FORMAL_DIR:-${here}/../build/formal}"
export TMPDIR="${TMPDIR:-/tmp}"

for tool in sby yosys yosys-smtbmc bitwuzla; do
  command -v "$tool" >/dev/null || { echo "missing tool: $tool" >&2; exit 1; }
done

shopt -s nullglob
jobs=("${here}"/*.sby)
if ((${#jobs[@]} == 0)); then
  echo "no .sby files in ${here}" >&2
  exit 1
fi

mkdir -p "${out}"
cd "${here}"
status=0
for job in "${jobs[@]}"; do
  name="$(basename "${job}" .sby)"
  log="${out}/${name}.log"
  start=${SECONDS}
  sby -f "${job}" --prefix "${out}/${name}" >"${log}" 2>&1
  rc=$?
  tasks=$(grep -c "DONE (" "${log}")
  passed=$(grep -c "DONE (PASS" "${log}")
  if ((rc == 0 && tasks > 0 && passed == tasks)); then
    echo "PASS ${name}: ${passed} task(s), $((SECONDS - start)) s"
  else
    echo "FAIL ${name}: ${passed} of ${tasks} task(s) passed, rc ${rc}, log ${log}"
    grep -E "failed assertion|ERROR|DONE" "${log}" | head -n 10
    status=1
  fi
done
exit ${status}

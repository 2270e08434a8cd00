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
files=("${here}"/*.sby)
if ((${#files[@]} == 0)); then
  echo "no .sby files in ${here}" >&2
  exit 1
fi

# the jobs run side by side, at most one per core
cores=$(nproc)
mkdir -p "${out}"
cd "${here}"

run_job() {
  local name="$1"
  local log="${out}/${name}.log"
  local start=${SECONDS}
  rm -f "${out}/${name}.result"
  sby -f "${here}/${name}.sby" --prefix "${out}/${name}" >"${log}" 2>&1
  echo "$? $((SECONDS - start))" >"${out}/${name}.result"
}

names=()
for file in "${files[@]}"; do
  names+=("$(basename "${file}" .sby)")
  while (($(jobs -rp | wc -l) >= cores)); do
    wait -n
  done
  run_job "${names[-1]}" &
done
wait

status=0
for name in "${names[@]}"; do
  log="${out}/${name}.log"
  read -r rc seconds <"${out}/${name}.result" || { rc=1; seconds=0; }
  tasks=$(grep -c "DONE (" "${log}")
  passed=$(grep -c "DONE (PASS" "${log}")
  if ((rc == 0 && tasks > 0 && passed == tasks)); then
    echo "PASS ${name}: ${passed} task(s), ${seconds} s"
  else
    echo "FAIL ${name}: ${passed} of ${tasks} task(s) passed, rc ${rc}, log ${log}"
    grep -E "failed assertion|ERROR|DONE" "${log}" | head -n 10
    status=1
  fi
done
exit ${status}

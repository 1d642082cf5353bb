#!/usr/bin/env bash
# ============================================================================
# run_formal.sh : run every SymbiYosys job of a block and tabulate results
# ============================================================================
set -u

script_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
repo_dir=$(cd "${script_dir}/../.." && pwd)
block=${1:?usage: run_formal.sh BLOCK}

python3 "${repo_dir}/scripts/block.py" "${block}" formal >/dev/null || exit 1
job_timeout=${FORMAL_TIMEOUT:-$(python3 "${repo_dir}/scripts/block.py" "${block}" formal.timeout)} || exit 1
work_root="${repo_dir}/$(python3 "${repo_dir}/scripts/block.py" "${block}" formal.work)"
run_dir="${repo_dir}/$(python3 "${repo_dir}/scripts/block.py" "${block}" formal.run_dir)"
sby_glob=$(python3 "${repo_dir}/scripts/block.py" "${block}" formal.jobs)

export TMPDIR=/tmp
mkdir -p "${work_root}"
cd "${run_dir}"

# ----------------------------------------------------------------------------
# Option lookup in the task's resolved configuration
# ----------------------------------------------------------------------------
section_lines() {
  awk -v want="[$2]" '
    /^\[/ { inside = ($0 == want); next }
    inside && NF && $1 !~ /^#/ { print }
  ' <<<"$1"
}

# ----------------------------------------------------------------------------
# Jobs, run in parallel
# ----------------------------------------------------------------------------
jobs=()
: >"${work_root}/jobs.txt"
for sby_file in ${sby_glob}; do
  stem=$(basename "${sby_file}" .sby)
  for task in $(sby --dumptasks "${sby_file}"); do
    job="${stem#mlb_}_${task}"
    config=$(sby --dumpcfg "${sby_file}" "${task}")
    engine=$(section_lines "${config}" engines | head -n 1)
    mode=$(section_lines "${config}" options | awk '$1 == "mode" { print $2 }')
    depth=$(section_lines "${config}" options | awk '$1 == "depth" { print $2 }')
    if [[ "${mode}" == "prove" ]]; then
      depth="unbounded"
    elif [[ -z "${depth}" ]]; then
      depth="20"
    fi
    jobs+=("${job}|${engine}|${mode}|${depth}")
    printf '%s\t%s\n' "${job}" \
      "cd '${run_dir}' && sby -f -d '${work_root}/${job}' '${sby_file}' '${task}'" >>"${work_root}/jobs.txt"
  done
done
if [[ ${#jobs[@]} -eq 0 ]]; then
  echo "no SymbiYosys jobs match ${sby_glob} in ${run_dir}"
  exit 1
fi
echo "running ${#jobs[@]} jobs of ${block}, logs in ${work_root}"
rm -f "${work_root}/results.tsv"
python3 "${repo_dir}/scripts/jobs.py" --logs "${work_root}" --timeout "${job_timeout}" <"${work_root}/jobs.txt"

# ----------------------------------------------------------------------------
# Results table
# ----------------------------------------------------------------------------
# Anything short of PASS counts as a failure, including a timeout or a run
# that never wrote its status file.
failures=0
echo
printf '%-24s %-14s %-6s %-10s %s\n' "job" "engine" "mode" "depth" "result"
printf '%-24s %-14s %-6s %-10s %s\n' "------------------------" "--------------" "------" "----------" "------"
for row in "${jobs[@]}"; do
  IFS='|' read -r job engine mode depth <<<"${row}"
  rc=$(awk -F'\t' -v job="${job}" '$1 == job { print $2 }' "${work_root}/results.tsv")
  if [[ "${rc}" == "timeout" ]]; then
    result="TIMEOUT"
  elif [[ -s "${work_root}/${job}/status" ]]; then
    result=$(awk '{ print $1; exit }' "${work_root}/${job}/status")
  else
    result="ERROR"
  fi
  if [[ "${result}" != "PASS" || "${rc}" != "0" ]]; then
    [[ "${result}" == "PASS" ]] && result="ERROR"
    failures=$((failures + 1))
  fi
  printf '%-24s %-14s %-6s %-10s %s\n' "${job}" "${engine}" "${mode}" "${depth}" "${result}"
done

if [[ ${failures} -ne 0 ]]; then
  echo
  echo "${failures} job(s) did not pass, logs in ${work_root}"
  exit 1
fi

#!/usr/bin/env bash
# ============================================================================
# run_formal.sh : run every SymbiYosys job of a block and tabulate results
# ============================================================================
set -u

script_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
repo_dir=$(cd "${script_dir}/../.." && pwd)
block=${1:-lbist}
job_timeout=${FORMAL_TIMEOUT:-240}

# The LBIST's jobs name their files from dv/formal, the node's from the
# repository root.
case ${block} in
  lbist)
    work_root="${repo_dir}/build/formal"
    run_dir="${script_dir}"
    sby_glob="mlb_*.sby"
    ;;
  sn)
    work_root="${repo_dir}/build/formal_sn"
    run_dir="${repo_dir}"
    sby_glob="dv/sn/formal/mlb_*.sby"
    ;;
  *)
    echo "unknown block ${block} (lbist or sn)" >&2
    exit 1
    ;;
esac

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

rows=()
failures=0

for sby_file in ${sby_glob}; do
  stem=$(basename "${sby_file}" .sby)
  for task in $(sby --dumptasks "${sby_file}"); do
    job="${stem#mlb_}_${task}"
    work_dir="${work_root}/${job}"
    config=$(sby --dumpcfg "${sby_file}" "${task}")

    engine=$(section_lines "${config}" engines | head -n 1)
    mode=$(section_lines "${config}" options | awk '$1 == "mode" { print $2 }')
    depth=$(section_lines "${config}" options | awk '$1 == "depth" { print $2 }')
    if [[ "${mode}" == "prove" ]]; then
      depth="unbounded"
    elif [[ -z "${depth}" ]]; then
      depth="20"
    fi

    echo "running ${job} (${engine}, ${mode})"
    timeout "${job_timeout}" sby -f -d "${work_dir}" "${sby_file}" "${task}" \
      >"${work_root}/${job}.log" 2>&1
    rc=$?

    # Anything short of PASS counts as a failure, including a timeout or a
    # run that never wrote its status file.
    if [[ ${rc} -eq 124 ]]; then
      result="TIMEOUT"
    elif [[ -s "${work_dir}/status" ]]; then
      result=$(awk '{ print $1; exit }' "${work_dir}/status")
    else
      result="ERROR"
    fi
    if [[ "${result}" != "PASS" || ${rc} -ne 0 ]]; then
      [[ "${result}" == "PASS" ]] && result="ERROR"
      failures=$((failures + 1))
    fi

    rows+=("${job}|${engine}|${mode}|${depth}|${result}")
  done
done

# ----------------------------------------------------------------------------
# Results table
# ----------------------------------------------------------------------------
echo
printf '%-18s %-14s %-6s %-10s %s\n' "job" "engine" "mode" "depth" "result"
printf '%-18s %-14s %-6s %-10s %s\n' "------------------" "--------------" "------" "----------" "------"
for row in "${rows[@]}"; do
  IFS='|' read -r job engine mode depth result <<<"${row}"
  printf '%-18s %-14s %-6s %-10s %s\n' "${job}" "${engine}" "${mode}" "${depth}" "${result}"
done

if [[ ${failures} -ne 0 ]]; then
  echo
  echo "${failures} job(s) did not pass, logs in ${work_root}"
  exit 1
fi

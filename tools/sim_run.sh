#!/usr/bin/env bash
# Compile and run one simulation with the team simulator.
set -euo pipefail

usage() {
  cat >&2 <<'USAGE'
usage: sim_run.sh -f FILELIST [-f FILELIST ...] --top TOP --seed N --build-dir DIR
                  [--define NAME[=VALUE]] [--plusarg +ARG] [--random-init MODULE]
                  [--threads N] [--cache DIR] [-- EXTRA ...]
exit: 0 pass, 1 test failed, 2 bad arguments or missing file, 3 build refused
USAGE
  exit 2
}

filelists=()
defines=()
plusargs=()
extra=()
top=""
seed=""
build_dir=""
random_module=""
threads=1
cache=""

while [[ $# -gt 0 ]]; do
  case "$1" in
    -f) filelists+=("$2"); shift 2 ;;
    --top) top="$2"; shift 2 ;;
    --seed) seed="$2"; shift 2 ;;
    --build-dir) build_dir="$2"; shift 2 ;;
    --define) defines+=("+define+$2"); shift 2 ;;
    --plusarg) plusargs+=("$2"); shift 2 ;;
    --random-init) random_module="$2"; shift 2 ;;
    --threads) threads="$2"; shift 2 ;;
    --cache) cache="$2"; shift 2 ;;
    --) shift; extra=("$@"); break ;;
    *) echo "sim_run.sh: unknown argument $1" >&2; usage ;;
  esac
done

[[ ${#filelists[@]} -gt 0 && -n "$top" && -n "$seed" && -n "$build_dir" ]] || usage
for filelist in "${filelists[@]}"; do
  if [[ ! -f "$filelist" ]]; then
    echo "sim_run.sh: missing file list $filelist" >&2
    exit 2
  fi
done

mkdir -p "$build_dir"
status="$build_dir/sim_seed$seed.status"
rm -f "$status"

args=()
for filelist in "${filelists[@]}"; do
  args+=(-F "$filelist")
done

# Compiled models kept in DIR are reused by later runs with the same sources and
# options. Poppy checks the sources of a kept model before it uses it.
if [[ -n "$cache" ]]; then
  mkdir -p "$cache"
  args+=(--cache "$cache")
fi

# Random two-state start of the design under test, drawn from the test seed
if [[ -n "$random_module" ]]; then
  args+=("--two-state=random:$seed" --two-state-module "$random_module")
fi

set +e
poppy sim "${args[@]}" "${defines[@]}" --top "$top" --seed "$seed" --threads "$threads" \
  --status "$status" --status-ended "${extra[@]}" "${plusargs[@]}"
rc=$?
set -e

# STATUS
# The status file holds "refused" or "ran ERRORS" and then how the run ended.
if [[ ! -f "$status" ]]; then
  echo "sim_run.sh: simulator wrote no status (exit $rc)" >&2
  exit 1
fi
read -r outcome errors < <(sed -n 1p "$status")
read -r ending _ < <(sed -n 2p "$status")

if [[ "$outcome" == "refused" ]]; then
  echo "sim_run.sh: build refused" >&2
  exit 3
fi
if [[ "$outcome" != "ran" ]]; then
  echo "sim_run.sh: unexpected status line: $(sed -n 1p "$status")" >&2
  exit 1
fi
if [[ "$rc" -ne 0 || "$errors" != "0" ]]; then
  echo "sim_run.sh: simulation failed (exit $rc, $errors errors, ended by $ending)" >&2
  exit 1
fi

# A run that stops for lack of events never reached the end of its test.
if [[ "$ending" != "finish" ]]; then
  echo "sim_run.sh: simulation ended by $ending, not by \$finish" >&2
  exit 1
fi
exit 0

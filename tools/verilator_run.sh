#!/usr/bin/env bash
# Build once per build folder and run one seed with Verilator.
set -euo pipefail

usage() {
  cat >&2 <<'USAGE'
usage: verilator_run.sh -f FILELIST [-f FILELIST ...] --top TOP --seed N --build-dir DIR
                        [--define NAME[=VALUE]] [--plusarg +ARG] [--random-init MODULE]
                        [--threads N] [--coverage] [--build-only | --run-only]
                        [-- EXTRA_BUILD_ARGS ...]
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
build_only=0
run_only=0
coverage=0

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
    --build-only) build_only=1; shift ;;
    --run-only) run_only=1; shift ;;
    --coverage) coverage=1; shift ;;
    --) shift; extra=("$@"); break ;;
    *) echo "verilator_run.sh: unknown argument $1" >&2; usage ;;
  esac
done

[[ -n "$seed" || "$build_only" -eq 1 ]] || usage
[[ ${#filelists[@]} -gt 0 && -n "$top" && -n "$build_dir" ]] || usage
for filelist in "${filelists[@]}"; do
  if [[ ! -f "$filelist" ]]; then
    echo "verilator_run.sh: missing file list $filelist" >&2
    exit 2
  fi
done

mkdir -p "$build_dir"
build_dir="$(cd "$build_dir" && pwd)"
obj_dir="$build_dir/obj_dir"

args=()
for filelist in "${filelists[@]}"; do
  args+=(-F "$filelist")
done

# COVERAGE
# Line coverage also gives the branch points of every if and case, and user
# coverage the cover properties and covergroups. Each run writes coverage.dat
# into its own folder.
# The engine's unit testbench becomes one initial process of about half a
# million lines of C++, which took over 12 minutes of processor time to
# compile at -O1 and had not finished, against one minute at -O0. Coverage
# models are therefore compiled with -O0, and run slower.
coverage_build=()
coverage_run=()
if [[ "$coverage" -eq 1 ]]; then
  coverage_build=(--coverage-line --coverage-user -CFLAGS -O0 "$(dirname "$0")/coverage.vlt")
  coverage_run=("+verilator+coverage+file+$PWD/coverage.dat")
fi

# BUILD
# Seeds of one test share the model. The lock makes later seeds wait for the
# first build, after which Verilator finds its output up to date. A run-only
# call takes the model that an earlier --build-only call left, even if a
# source has changed since.
rc=0
if [[ "$run_only" -eq 0 ]]; then
  set +e
  (
    flock 9
    verilator --binary --timing --assert --x-initial unique \
      -Wno-fatal -Wno-lint -Wno-style \
      -j "$threads" --top-module "$top" -Mdir "$obj_dir" -o sim \
      "${coverage_build[@]}" "${args[@]}" "${defines[@]}" "${extra[@]}"
  ) 9> "$build_dir/build.lock"
  rc=$?
  set -e
fi
if [[ "$rc" -ne 0 || ! -x "$obj_dir/sim" ]]; then
  echo "verilator_run.sh: build refused (exit $rc)" >&2
  exit 3
fi
if [[ "$build_only" -eq 1 ]]; then
  exit 0
fi

# RUN
reset_mode=0
if [[ -n "$random_module" ]]; then
  reset_mode=2
fi

log="$(mktemp)"
trap 'rm -f "$log"' EXIT
set +e
"$obj_dir/sim" "+verilator+seed+$seed" "+verilator+rand+reset+$reset_mode" \
  "${coverage_run[@]}" "${plusargs[@]}" 2>&1 | tee "$log"
rc=${PIPESTATUS[0]}
set -e

if [[ "$rc" -ne 0 ]]; then
  echo "verilator_run.sh: simulation failed (exit $rc)" >&2
  exit 1
fi

# A run that stops for lack of events never reached the end of its test.
if ! grep -q '^- Verilator: \$finish at' "$log"; then
  echo "verilator_run.sh: simulation ended without \$finish" >&2
  exit 1
fi
if [[ "$coverage" -eq 1 && ! -s coverage.dat ]]; then
  echo "verilator_run.sh: no coverage data written" >&2
  exit 1
fi
exit 0

#!/usr/bin/env bash
# Run one simulation of a netlist with the team simulator, without the cells' timing.
set -euo pipefail

# The cell models' specify blocks are turned off, so the netlist runs with
# zero delays and no timing checks, as the RTL does.
exec "$(dirname "$0")/sim_run.sh" "$@" -- -nospecify

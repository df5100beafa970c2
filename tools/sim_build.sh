#!/usr/bin/env bash
# Compiles one test in the simulator without running it; arguments as for sim.sh
exec "$(dirname "$0")/sim.sh" "$@" --lint-only

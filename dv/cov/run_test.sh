#!/usr/bin/env bash
# One suite line on the coverage build, with a coverage file of its own
set -u
: "${COV_BIN:?}" "${COV_DATA:?}"
tag=$(printf '%s\n' "$@" | sed -n 's/^+\(TEST\|CABLE\|PPM\|SEED\)=//p' | paste -sd_)
exec "$COV_BIN" "$@" "+verilator+coverage+file+$COV_DATA/$tag.dat"

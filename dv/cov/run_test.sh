#!/usr/bin/env bash
# One suite line on its coverage build, with a coverage file of its own
set -u
: "${COV_BIN:?}" "${COV_LINK_BIN:?}" "${COV_LINK_TESTS:?}" "${COV_DATA:?}"
name=$(printf '%s\n' "$@" | sed -n 's/^+TEST=//p')
tag=$(printf '%s\n' "$@" | sed -n 's/^+\(TEST\|CABLE\|PPM\|SEED\)=//p' | paste -sd_)

binary=$COV_BIN
[[ $name =~ $COV_LINK_TESTS ]] && binary=$COV_LINK_BIN
exec "$binary" "$@" "+verilator+coverage+file+$COV_DATA/$tag.dat"

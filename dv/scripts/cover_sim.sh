#!/usr/bin/env bash
# =============================================================================
# cover_sim.sh : Coverage simulator writing one data file per test
# =============================================================================

name=unnamed
for argument in "$@"; do
  case $argument in
    +test=*) name=${argument#+test=} ;;
  esac
done
exec "${COVER_SIM:?}" "$@" "+verilator+coverage+file+${COVER_DATA:?}/$name.dat"

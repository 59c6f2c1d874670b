#!/usr/bin/env bash
# stands in for the testbench binary, so that each test writes its own coverage data file
test=clean
seed=1
for arg in "$@"; do
  case $arg in
    +TEST=*) test=${arg#+TEST=} ;;
    +SEED=*) seed=${arg#+SEED=} ;;
  esac
done
here=$(dirname "$0")
exec "$here/dj_tb_cov" "$@" "+verilator+coverage+file+$here/../data/$test-$seed.dat"

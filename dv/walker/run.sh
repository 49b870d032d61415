#!/usr/bin/env bash
# Set walker testbench

unit=walker
top=pt_walker_tb
sources=(
  rtl/pt_pkg.sv rtl/pt_walk_pkg.sv rtl/pt_find_first.sv rtl/pt_fifo.sv
  rtl/pt_walk_poison.sv rtl/pt_walk_issue.sv rtl/pt_set_walker.sv rtl/pt_maint_ctrl.sv
  dv/walker/pt_walker_tb.sv
)
vflags=(-Wno-MULTIDRIVEN)
seeds=${WALKER_SEEDS:-}
jobs=${WALKER_JOBS:-2}

# Seed, then the settings of that run
runs=(
  "1 +slices_log2=2 +car_ways=2 +exit=1"
  "2 +slices_log2=1 +car_ways=1 +exit=2 +reset_walk=2"
  "3 +slices_log2=0 +car_ways=16 +exit=0"
  "4 +slices_log2=2 +car_ways=16 +exit=2 +mem_ready=0"
  "5 +slices_log2=1 +car_ways=2 +exit=1 +overlap=1 +busy_pct=20 +retry_pct=20"
  "6 +slices_log2=0 +car_ways=1 +exit=1 +max_latency=20 +ready_pct=30 +reset_walk=4"
  "7 +slices_log2=2 +car_ways=1 +exit=0 +overlap=1 +density=60"
  "8 +slices_log2=1 +car_ways=16 +exit=1 +mem_ready=0 +busy_pct=15"
  "9 +slices_log2=0 +car_ways=2 +exit=2 +maint=10 +retry_pct=30"
  "10 +slices_log2=2 +car_ways=2 +exit=0 +exit_during=1 +maint=2"
  "11 +slices_log2=0 +car_ways=4 +exit=0 +exit_during=1 +maint=2 +busy_pct=15"
  "12 +slices_log2=1 +car_ways=16 +exit=0 +exit_during=1 +maint=2"
  "13 +slices_log2=2 +car_ways=2 +exit=1 +exit_during=1 +exit_scope=3 +maint=2"
  "14 +slices_log2=1 +car_ways=4 +exit=2 +exit_during=1 +exit_scope=1 +maint=2 +busy_pct=15"
  "15 +slices_log2=0 +car_ways=16 +exit=1 +exit_during=1 +exit_scope=0 +maint=2 +retry_pct=20"
  "16 +slices_log2=2 +car_ways=1 +exit=2 +exit_during=1 +exit_scope=3 +maint=2"
  "17 +slices_log2=1 +car_ways=2 +exit=1 +exit_during=1 +exit_scope=2 +maint=2"
  "18 +slices_log2=2 +car_ways=2 +exit=0 +exit_during=1 +exit_first=1 +exit_scope=3 +maint=2 +max_latency=20 +ready_pct=30"
  "19 +slices_log2=0 +car_ways=1 +exit=1 +exit_during=1 +exit_first=1 +exit_scope=1 +maint=2 +max_latency=16"
  "20 +slices_log2=2 +car_ways=1 +exit=0 +maint=2 +ready_rise=64"
  "21 +slices_log2=1 +car_ways=2 +exit=1 +maint=2 +ready_rise=200 +busy_pct=15 +retry_pct=15"
  "22 +slices_log2=2 +car_ways=3 +exit=2 +maint=2 +ready_rise=320 +overlap=1"
  "23 +slices_log2=0 +car_ways=16 +exit=1 +maint=2 +ready_rise=128 +max_latency=20 +ready_pct=30"
)

source "$(dirname "$0")/../run_unit.sh"

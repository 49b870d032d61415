#!/usr/bin/env bash
# Set-cooperation unit testbench

unit=sc
top=pt_sc_tb
sources=(--x-assign unique --x-initial unique -f dv/sc/pt_sc.f dv/sc/pt_sc_tb.sv)
seeds=${SC_SEEDS:-}
jobs=${SC_JOBS:-2}
random_state=1

# Run in SC_SIM, a script that compiles and runs in one step, when it is set
sim=${SC_SIM:-}
sim_list=dv/sc/pt_sc.f
sim_tb=dv/sc/pt_sc_tb.sv

# Seed, then the settings of that run
runs=(
  "1 +test=pressure_directed"
  "2 +test=pressure +cycles=20000"
  "3 +test=pressure +cycles=20000 +pool=24 +up_pct=60"
  "4 +test=pressure +cycles=20000 +alpha_mode=2"
  "5 +test=pressure +cycles=20000 +pool=64 +reset_at=7011"
  "6 +test=decide_directed"
  "7 +test=decide +vectors=200000"
  "8 +test=decide +vectors=200000"
  "9 +test=retq +cycles=20000"
  "10 +test=retq +cycles=20000 +push_pct=100 +ready_pct=30 +wb_ready_pct=20"
  "11 +test=retq +cycles=20000 +data_delay=14 +noway_pct=40 +latency=2"
  "12 +test=retq +cycles=20000 +push_pct=80 +retry_pct=40 +reject_pct=40"
  "13 +test=retq +cycles=20000 +push_pct=60 +reset_at=9001"
  "14 +test=sct +vectors=100000"
)

source "$(dirname "$0")/../run_unit.sh"

#!/usr/bin/env bash
# Slice testbench

unit=slice
top=pt_slice_tb
filelist=${SLICE_FILELIST:-rtl/pt_llc.f}
sources=(-f "$filelist" dv/slice/pt_slice_tb.sv)
vflags=(-Wno-MULTIDRIVEN)
seeds=${SLICE_SEEDS:-}
jobs=${SLICE_JOBS:-2}

# Run in SLICE_SIM, a script that compiles and runs in one step, when it is set
sim=${SLICE_SIM:-}
sim_list=$filelist
sim_tb=dv/slice/pt_slice_tb.sv

# Seed, then the settings of that run
runs=(
  "1 +requests=20000"
  "2 +requests=20000 +full_pct=10"
  "3 +requests=20000 +read_pct=80 +tags=40"
  "4 +requests=20000 +mask_change_pct=20"
  "5 +requests=20000 +enable=0"
  "6 +requests=20000 +ready_pct=30 +mem_ready_pct=30"
  "7 +requests=20000 +sets=1 +tags=20 +outstanding=64"
  "8 +requests=20000 +min_latency=60 +max_latency=400"
  "9 +requests=20000 +reset_at=9000"
  "10 +requests=20000 +narrow=0 +sets=8 +tags=40"
  "11 +requests=20000 +sets=1 +tags=2 +narrow=2 +same_line_pct=50 +gap_max=3"
  "12 +requests=20000 +sets=1 +tags=3 +narrow=2 +mask_change_pct=100 +same_line_pct=50"
  "13 +requests=20000 +sets=2 +tags=4 +narrow=2 +same_line_pct=80 +full_pct=60"
  "14 +requests=20000 +sets=1 +tags=18 +narrow=0 +same_line_pct=30 +outstanding=96"
  "15 +requests=20000 +toggle_pct=5 +mask_change_pct=10 +gap_max=2"
  "16 +requests=20000 +retention=1 +sets=2 +tags=30 +narrow=0"
  "17 +requests=20000 +retention=2 +sets=2 +tags=30 +narrow=0"
  "18 +requests=20000 +retention=1 +sets=1 +tags=24 +same_line_pct=30 +mask_change_pct=20"
  "19 +requests=20000 +retention=2 +sets=3 +tags=30 +narrow=2 +mask_change_pct=50 +full_pct=60"
  "20 +requests=20000 +retention=1 +sets=2 +tags=40 +narrow=0 +toggle_pct=5 +reset_at=9000"
  "21 +requests=20000 +retention=2 +sets=1 +tags=30 +narrow=0 +same_line_pct=50 +gap_max=2 +min_latency=60 +max_latency=400"
  "22 +requests=20000 +retention=1 +sets=2 +tags=30 +narrow=0 +read_pct=100 +tag_inj=100"
  "23 +requests=20000 +retention=2 +sets=1 +tags=30 +narrow=0 +read_pct=100 +tag_inj=50 +mask_change_pct=20"
  "24 +requests=20000 +retention=1 +sets=3 +tags=30 +narrow=2 +read_pct=100 +tag_inj=30 +reset_at=9000"
  "25 +directed=wr8_home_dirty +sets=1 +tags=16 +narrow=2"
  "26 +directed=wr8_home_clean +sets=1 +tags=16 +narrow=2"
  "27 +directed=wr10_walk_hold +sets=1 +tags=16 +narrow=2"
  "28 +requests=6000 +retention=1 +sets=2 +tags=30 +narrow=0 +hold_walk=1"
  "29 +requests=20000 +credit_delay=12 +ready_pct=60 +mem_ready_pct=60"
  "30 +requests=20000 +walk_pct=20 +slice_id=2"
  "31 +requests=20000 +retention=2 +sets=2 +tags=30 +narrow=0 +walk_pct=20 +credit_delay=8 +mem_ready_pct=40 +slice_id=3"
  "32 +requests=2000 +latency=1"
  "33 +requests=20000 +retention=1 +sets=2 +tags=30 +narrow=0 +full_pct=60 +walk_pct=30 +credit_delay=20 +ready_pct=30 +mem_ready_pct=30 +slice_id=1"
  "1711 +requests=20000 +retention=2 +sets=2 +tags=30 +narrow=0"
  "1908 +requests=20000 +retention=2 +sets=3 +tags=30 +narrow=2 +mask_change_pct=50 +full_pct=60"
  "2901 +requests=20000 +retention=2 +sets=2 +tags=30 +narrow=0 +ready_pct=30 +mem_ready_pct=30"
  "3503 +requests=20000 +retention=2 +sets=1 +tags=40 +narrow=1 +na_pct=0 +full_pct=0 +same_line_pct=30"
)

source "$(dirname "$0")/../run_unit.sh"

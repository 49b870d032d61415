#!/usr/bin/env bash
# Layout report check
# Usage: syn/check_layout.sh NAME FLOW_DIR

set -uo pipefail

name=$1
reports=$2/reports/asap7/$name/base
results=$2/results/asap7/$name/base
errors=0

fail() {
  echo "check_layout: $name: $*"
  errors=$((errors + 1))
}

# Check that every report is there
for file in "$reports/5_route_drc.rpt" "$reports/6_signoff.rpt" "$reports/6_check_setup.rpt" \
  "$results/6_final.v" "$results/6_final.gds"; do
  [ -f "$file" ] || fail "missing $file"
done
[ "$errors" -eq 0 ] || exit 1

# Count the router's DRC violations
drc=$(grep -c '^ *violation type:' "$reports/5_route_drc.rpt")
unknown=$(grep -v -c -E '^\s*(violation type:|srcs:|bbox =|congestion information:|$)' \
  "$reports/5_route_drc.rpt")
[ "$unknown" -eq 0 ] || fail "$unknown unparsed lines in 5_route_drc.rpt"
[ "$drc" -eq 0 ] || fail "$drc router DRC violations"

# Read the sign-off figures, one per line
declare -A figure
while read -r key rest; do
  case $key in
    cells | macros | design_area_um2 | signal_nets | unrouted_nets)
      figure[$key]=$rest ;;
    setup_slack_ps | hold_slack_ps | setup_failing_endpoints | hold_failing_endpoints)
      read -r corner value <<<"$rest"
      figure[$key.$corner]=$value ;;
    *)
      fail "unparsed line in 6_signoff.rpt: $key $rest" ;;
  esac
done <"$reports/6_signoff.rpt"

# Check that every section is there and clean
for key in cells macros design_area_um2 signal_nets unrouted_nets \
  setup_slack_ps.WC hold_slack_ps.WC setup_slack_ps.BC hold_slack_ps.BC \
  setup_failing_endpoints.WC hold_failing_endpoints.WC \
  setup_failing_endpoints.BC hold_failing_endpoints.BC; do
  if [ -z "${figure[$key]:-}" ]; then
    fail "6_signoff.rpt has no $key"
    figure[$key]=missing
  fi
done
[ "${figure[unrouted_nets]}" = 0 ] || fail "${figure[unrouted_nets]} nets not routed"
for corner in WC BC; do
  for check in setup hold; do
    slack=${figure[${check}_slack_ps.$corner]}
    count=${figure[${check}_failing_endpoints.$corner]}
    if ! awk -v s="$slack" 'BEGIN { exit !(s ~ /^-?[0-9.]+$/ && s >= 0) }'; then
      fail "$check slack $slack ps at $corner"
    fi
    [ "$count" = 0 ] || fail "$count $check failing endpoints at $corner"
  done
done

# Check that every port has both delays and every endpoint is timed
if grep -q '[^[:space:]]' "$reports/6_check_setup.rpt"; then
  fail "constraint gaps in 6_check_setup.rpt:"
  head -5 "$reports/6_check_setup.rpt"
fi

printf '%-16s cells %6s  macros %2s  area %9s um2  setup WC %7s BC %7s  hold WC %6s BC %6s  DRC %s  unrouted %s\n' \
  "$name" "${figure[cells]}" "${figure[macros]}" "${figure[design_area_um2]}" \
  "${figure[setup_slack_ps.WC]}" "${figure[setup_slack_ps.BC]}" \
  "${figure[hold_slack_ps.WC]}" "${figure[hold_slack_ps.BC]}" "$drc" "${figure[unrouted_nets]}"
if [ "$errors" -ne 0 ]; then
  echo "check_layout: $name FAILED, $errors problems"
  exit 1
fi
echo "check_layout: $name passed"

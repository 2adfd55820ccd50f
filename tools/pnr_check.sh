#!/usr/bin/env bash
# =============================================================================
# pnr_check.sh : judge the final layout reports
# =============================================================================
set -u
reports=$1
logs=$2
corners=${3:-}
finish=$reports/6_finish.rpt
slack=$reports/6_corners.rpt
route=$logs/5_2_route.log
status=0

for file in "$finish" "$slack" "$route"; do
  [ -s "$file" ] || { echo "pnr: missing report $file"; exit 1; }
done
[ -n "$corners" ] || { echo "pnr: no corner list given"; exit 1; }

# Router
drc=$(grep "Number of violations" "$route" | tail -n 1 | sed 's/.*= *//; s/\.$//')
[ -n "$drc" ] || { echo "pnr: no violation count in $route"; exit 1; }
echo "pnr: router DRC violations $drc"
[ "$drc" = "0" ] || { echo "pnr: router DRC violations remain"; status=1; }

unrouted=$(awk '/^unrouted_nets / {print $2}' "$slack")
[ -n "$unrouted" ] || { echo "pnr: no unrouted net count in $slack"; exit 1; }
echo "pnr: unrouted nets $unrouted"
[ "$unrouted" = "0" ] || { echo "pnr: unrouted nets remain"; status=1; }

# Setup and hold at each corner
for corner in $corners; do
  line=$(grep "^corner $corner " "$slack")
  [ -n "$line" ] || { echo "pnr: corner $corner missing from $slack"; status=1; continue; }
  echo "pnr: $line"
  for key in setup_worst setup_tns hold_worst hold_tns; do
    value=$(echo "$line" | awk -v k="$key" '{for (i = 1; i < NF; i++) if ($i == k) print $(i + 1)}')
    if ! [[ "$value" =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
      echo "pnr: $corner $key unreadable ($value)"
      status=1
    elif awk -v v="$value" 'BEGIN { exit !(v + 0 < 0) }'; then
      echo "pnr: $corner $key negative"
      status=1
    fi
  done
done

# Port delays
ports=$(awk '/^ports_checked / {print $2}' "$slack")
missing=$(awk '/^port_delays_missing / {print $2}' "$slack")
[ -n "$ports" ] && [ -n "$missing" ] || { echo "pnr: no port delay check in $slack"; exit 1; }
echo "pnr: ports checked $ports, minimum or maximum delays missing $missing"
[ "$ports" -gt 0 ] || { echo "pnr: no port checked"; status=1; }
[ "$missing" = "0" ] || { grep '^no_' "$slack" | head -n 10; status=1; }

exit $status

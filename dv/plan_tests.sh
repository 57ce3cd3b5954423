#!/bin/sh
# Fail when a test in a tests.list is not named in the plan's Tests section
root=$(cd "$(dirname "$0")/.." && pwd)
section=$(sed -n '/^Tests$/,/^Cover points$/p' "$root/doc/verification.rst")
[ -n "$section" ] || { echo "no Tests section in the verification plan"; exit 1; }
status=0
for name in $(grep -hvE '^[[:space:]]*(#|$)' "$root"/dv/*/tests.list | awk '{print $1}'); do
  if ! printf '%s\n' "$section" | grep -qw -- "$name"; then
    echo "not in the verification plan: $name"
    status=1
  fi
done

# Every counterexample of the protocol that is not a modelling slip must be
# a test in some tests.list
rows=$(awk '/^Counterexamples$/ {on = 1; next}
    on && /^\.\. list-table::/ {table = 1; next}
    table && /^[^ ]/ {exit}
    table && /^   \* - / {sub(/^   \* - /, ""); print}' "$root/doc/protocol.rst" \
  | grep -v '(modelling slip)$' | grep -vx 'test name')
[ -n "$rows" ] || { echo "no counterexamples in the protocol specification"; exit 1; }
listed=$(grep -hvE '^[[:space:]]*(#|$)' "$root"/dv/*/tests.list | awk '{print $1}')
for name in $rows; do
  if ! printf '%s\n' "$listed" | grep -qx -- "$name"; then
    echo "counterexample without a test: $name"
    status=1
  fi
done
exit $status

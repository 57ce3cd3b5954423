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
# a test in some tests.list. The first column of every table in the
# section, up to the next heading, names the test.
counterexamples() {
  awk -v title="$1" '/^[-=~^]+$/ && NR > 1 && prev != "" {if (prev == title) on = 1; else if (on) exit}
      on && /^   \* - / {sub(/^   \* - /, ""); print}
      {prev = $0}' "$root/doc/protocol.rst" \
    | grep -v '(modelling slip)$' | grep -vxE 'test( name)?'
}
listed=$(grep -hvE '^[[:space:]]*(#|$)' "$root"/dv/*/tests.list | awk '{print $1}')
for title in Counterexamples 'Two-socket counterexamples'; do
  rows=$(counterexamples "$title")
  [ -n "$rows" ] || { echo "no counterexamples under $title in the protocol specification"; status=1; continue; }
  for name in $rows; do
    if ! printf '%s\n' "$listed" | grep -qx -- "$name"; then
      echo "counterexample without a test: $name"
      status=1
    fi
  done
done
exit $status

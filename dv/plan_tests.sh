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
exit $status

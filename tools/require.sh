#!/usr/bin/env bash
# Fails when a tool that the make targets call is missing; these come with the machine image.
missing=0
for tool in gatesyn poppy; do
  if ! command -v "$tool" >/dev/null; then
    echo "required tool '$tool' is not installed" >&2
    missing=1
  fi
done
exit "$missing"

#!/usr/bin/env bash
# Prints a digest of the source tree at $1, build output and git data left out.
set -euo pipefail
cd "${1:?usage: digest.sh TREE}"
if git rev-parse --is-inside-work-tree >/dev/null 2>&1; then
  git ls-files -z --cached --others --exclude-standard
else
  find . -path ./build -prune -o -path ./.git -prune -o -type f -printf '%P\0'
fi | sort -z | xargs -0 -r sha256sum -- 2>/dev/null | sha256sum | cut -c1-16

#!/usr/bin/env bash
# Digest of the sources that a test run depends on
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
find rtl dv scripts -type f ! -name '*.pyc' -print0 | sort -z | xargs -0 sha1sum | sha1sum | cut -d' ' -f1

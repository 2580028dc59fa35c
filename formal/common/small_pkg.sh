#!/bin/sh
# Write a copy of the package with some of its sizes changed
set -e
source_pkg=$1
small_pkg=$2
shift 2

cp "$source_pkg" "$small_pkg"
for setting in "$@"; do
  name=${setting%%=*}
  value=${setting#*=}

  # Stop unless the size is one plain localparam line
  found=$(grep -c "localparam int unsigned $name = [0-9]*;" "$small_pkg" || true)
  if [ "$found" -ne 1 ]; then
    echo "small_pkg: $found lines set $name in $source_pkg, expected 1" >&2
    exit 1
  fi
  sed -i "s/localparam int unsigned $name = [0-9]*;/localparam int unsigned $name = $value;/" "$small_pkg"
  echo "small_pkg: $name = $value"
done

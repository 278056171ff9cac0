#!/usr/bin/env bash
set -euo pipefail

root=$1
list=$2

expand() {
  local line
  while read -r line || [[ -n $line ]]; do
    case $line in
      '' | '#'* | '//'*) ;;
      '-f '*) expand "${line#-f }" ;;
      -* | +*) echo "flist.sh: unsupported option in $1: $line" >&2; exit 1 ;;
      *) echo "$root/$line" ;;
    esac
  done < "$root/$1"
}

expand "$list"

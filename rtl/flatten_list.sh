#!/usr/bin/env bash
# Flatten a file list
set -euo pipefail

[ $# -eq 1 ] || { echo "usage: $0 LIST" >&2; exit 2; }

# Expand every -f or -F line in place and keep the first naming of each line.
# A unit list names the lists of the units it instantiates, so a shared unit
# such as fxn_pi is named more than once in the whole design, and lint refuses
# a file that is read twice.
awk -v top="$1" '
  function expand(list,    line, words, count, status, i) {
    if (list in expanded) {
      return
    }
    expanded[list] = 1
    while ((status = (getline line < list)) > 0) {
      sub(/[[:space:]]*(#|\/\/).*$/, "", line)
      count = split(line, words)
      if (count == 0) {
        continue
      }
      if ((words[1] == "-f" || words[1] == "-F") && count == 2) {
        expand(words[2])
        continue
      }
      line = words[1]
      for (i = 2; i <= count; i++) {
        line = line " " words[i]
      }
      if (!(line in named)) {
        named[line] = 1
        lines[++total] = line
      }
    }
    if (status < 0) {
      printf "flatten_list: error: cannot read %s\n", list > "/dev/stderr"
      failed = 1
    }
    close(list)
  }

  BEGIN {
    expand(top)
    if (failed) {
      exit 1
    }
    for (i = 1; i <= total; i++) {
      print lines[i]
    }
  }'

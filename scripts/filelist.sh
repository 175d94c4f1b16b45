#!/usr/bin/env bash
# Prints the source files of a file list, nested "-f" lists expanded, comments dropped.
expand() {
  while read -r line; do
    case "$line" in
      '' | '#'*) ;;
      '-f '*) expand <"${line#-f }" ;;
      *) echo "$line" ;;
    esac
  done
}
expand <"$1"

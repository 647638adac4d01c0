#!/usr/bin/env bash
# Coverage plan from the test lists
set -eu -o pipefail

# Say whether a file list reads the top level, following nested lists
reads_top() {
  local line
  while read -r line; do
    case "$line" in
      -F* | -f*) reads_top "$(dirname "$1")/$(echo "${line#-[Ff]}" | tr -d ' ')" && return 0 ;;
      *top/gob_top.sv) return 0 ;;
    esac
  done <"$1"
  return 1
}

# Split each test line into its build and its run
declare -A cfiles_of
grep -hvE '^\s*(#|$)' "$@" | while read -r name flist top seed rest; do
  defines="" cfiles="" args="+verilator+seed+$seed"
  for word in $rest; do
    case "$word" in
      -D* | -G*) defines="$defines $word" ;;
      *.c) cfiles="$cfiles $word" ;;
      rinit | rinit=*) args="$args +verilator+rand+reset+2" ;;
      alone) ;;
      *) args="$args $word" ;;
    esac
  done
  key=$(echo "${flist%.f} $top $defines" | sed -E 's#^dv/(unit/)?##; s#/files##; s# -[DG]# #g; s#[^A-Za-z0-9]+#_#g; s#_$##')
  if [ -z "${cfiles_of[$key]+set}" ]; then
    cover=""
    reads_top "$flist" && cover="-F dv/cover/files.f"
    printf 'build\t%s\t%s\t%s\t%s\t%s\n' "$key" "$flist" "$top" "$defines $cover" "$cfiles"
    cfiles_of[$key]=$cfiles
  elif [ "${cfiles_of[$key]}" != "$cfiles" ]; then
    echo "plan: test $name gives build $key other C files" >&2
    exit 1
  fi
  printf 'test\t%s\t%s\t%s\n' "$key" "$name" "$args"
done | awk -F '\t' '
  $1 == "build" {
    print "BUILDS += " $2
    print $2 ".flist := " $3
    print $2 ".top := " $4
    print $2 ".options := " $5
    print $2 ".cfiles := " $6
    next
  }
  { tests[$2] = tests[$2] $3 "\t" $4 "\n"; count[$2]++ }
  END {
    # Queue the builds with the most tests first, so that their tests start early
    while (length(count) > 0) {
      best = ""
      for (key in count) if (best == "" || count[key] > count[best] || (count[key] == count[best] && key < best)) best = key
      lines = split(tests[best], entries, "\n")
      for (i = 1; i < lines; i++) {
        split(entries[i], field, "\t")
        print "TESTS += " field[1]
        print field[1] ".build := " best
        print field[1] ".args := " field[2]
      }
      delete count[best]
    }
  }'

# shellcheck shell=bash

# Fail on any missing source of a file list
require_sources() {
  local list=$1 line missing=0
  if [[ ! -f $list ]]; then
    echo "error: file list $list does not exist" >&2
    return 1
  fi
  while read -r line; do
    case $line in
      '' | +* | //*) continue ;;
    esac
    if [[ ! -f $line ]]; then
      echo "error: $line (listed in $list) does not exist" >&2
      missing=1
    fi
  done <"$list"
  return $missing
}

# Fail on an RTL file that a file list leaves out
require_listed() {
  local list=$1 source missing=0
  for source in rtl/*.sv; do
    if ! grep -qxF "$source" "$list"; then
      echo "error: $source is not listed in $list" >&2
      missing=1
    fi
  done
  return $missing
}

# Simulation models of the register-file macros
macro_models() {
  local files=(dv/models/*.sv)
  if [[ ! -f ${files[0]} ]]; then
    echo "error: no macro model (dv/models/*.sv) for the GPF_MACRO_RAM build" >&2
    return 1
  fi
  printf '%s\n' "${files[@]}"
}

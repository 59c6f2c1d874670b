# sourced by the syn scripts from the repository root; reads rtl/dj_ldpc.f into the array files
# and stops through the caller's fail on a missing or empty list
read_file_list() {
  local line
  [ -f rtl/dj_ldpc.f ] || fail "rtl/dj_ldpc.f missing"
  files=()
  while read -r line; do
    line=${line%%#*}
    line=${line//[[:space:]]/}
    [ -n "$line" ] || continue
    [ -f "$line" ] || fail "missing file $line"
    files+=("$line")
  done < rtl/dj_ldpc.f
  [ "${#files[@]}" -gt 0 ] || fail "empty file list"
}

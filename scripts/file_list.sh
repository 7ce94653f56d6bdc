# =============================================================================
# file_list.sh : Verilator file list to plain paths
# =============================================================================

# Prints "file PATH" and "incdir PATH" lines, nested lists relative to their
# own folder
expand_list() {
  local list=$1 dir line
  dir=$(dirname "$list")
  while read -r line; do
    case "$line" in
      ""|//*) ;;
      +incdir+*) echo "incdir $dir/${line#+incdir+}" ;;
      "-F "*) expand_list "$dir/${line#-F }" ;;
      *) echo "file $dir/$line" ;;
    esac
  done < "$list"
}

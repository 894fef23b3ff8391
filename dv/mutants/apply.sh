# ============================================================================
# apply.sh : apply one mutant row to a file
# ============================================================================

# The line is found by its text with blanks squeezed and a trailing comment
# dropped, nearest to the line number of the draw. Prints the line it changed.
apply_mutant() {
  local path=$1 number=$2 old_text=$3 new_text=$4
  local changed
  changed=$(OLD=$old_text NEW=$new_text WANT=$number OUT=$path.mutant awk '
    function squeeze(text) {
      sub(/[ \t]*\/\/.*$/, "", text)
      gsub(/[ \t]+/, " ", text)
      sub(/^ /, "", text)
      sub(/ $/, "", text)
      return text
    }
    {
      source[NR] = $0
      if (squeeze($0) == ENVIRON["OLD"]) {
        distance = NR - ENVIRON["WANT"]
        if (distance < 0) distance = -distance
        if (best == 0 || distance < best_distance) {
          best = NR
          best_distance = distance
        }
      }
    }
    END {
      if (best == 0) exit 3
      for (i = 1; i <= NR; i++) {
        if (i == best) {
          match(source[i], /^[ \t]*/)
          print substr(source[i], 1, RLENGTH) ENVIRON["NEW"] > ENVIRON["OUT"]
        } else {
          print source[i] > ENVIRON["OUT"]
        }
      }
      print best
    }' "$path") || return 1
  mv "$path.mutant" "$path"
  echo "$changed"
}

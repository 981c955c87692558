# Known-issues list of the top-level tests, sourced by the test and coverage runners

# Print the entries of the list FILE as tab-separated fields (test, build, seed, failure line,
# reason). A line that is not an entry or a comment fails, so that a line in an old format
# cannot excuse a run.
known_lines() {
  awk '
    /^#/ || !NF { next }
    {
      n = split($0, part, / [|] /)
      words = split(part[1], key, " ")
      if (n != 3 || words != 3 || key[3] !~ /^[0-9]+$/ || part[2] !~ /[^ ]/ || part[3] !~ /[^ ]/) {
        printf "FAIL: %s line %d is not \"test build seed | failure line | reason\": %s\n",
          FILENAME, FNR, $0 > "/dev/stderr"
        bad = 1
        next
      }
      sub(/^ +/, "", part[2]); sub(/ +$/, "", part[2])
      printf "%s\t%s\t%s\t%s\t%s\n", key[1], key[2], key[3], part[2], part[3]
    }
    END { exit bad }
  ' "$1"
}

# The lines a failed run is known by: every missed target when the run went on to pass its
# end-of-run checks, otherwise its first error without the time and source position
failure_lines() {
  if grep -q 'TEST FAILED: [0-9]* missed targets, end-of-run checks passed' "$1"; then
    sed -n 's/^MISSED: //p' "$1" | sort -u
  else
    grep -m 1 -E '%(Error|Fatal)' "$1" | sed -E 's/^(\[[0-9]+\] )?%(Error|Fatal)(-[A-Z]+)?: ([^ :]+:[0-9]+: )?//'
  fi
}

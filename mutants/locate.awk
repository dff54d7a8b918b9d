# line of a file that holds a row's old text: MUTANT_OLD=TEXT awk -v line=N -f locate.awk FILE
# the recorded line when it still holds the text, else the nearest line that does (the earlier on a tie),
# else nothing; the text comes through the environment because -v would expand its backslashes
BEGIN {
  old = ENVIRON["MUTANT_OLD"]
}

{
  text = $0
  sub(/^[ \t]+/, "", text)
  sub(/[ \t]+$/, "", text)
  if (text != old) next
  distance = NR > line ? NR - line : line - NR
  if (found == "" || distance < best) {
    found = NR
    best = distance
  }
}

END {
  if (found != "") print found
}

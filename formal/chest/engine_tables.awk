# keeps taps g0 and g0 + 1 of every interpolation row, clears the other ten, and makes the
# output turn the identity
/FirCoef\[/ { inside = 1 }
/TurnRe\[/ { turn = 1; print; next }
/TurnIm\[/ { turn = 2; print; next }
turn && /^  \};/ { turn = 0 }
turn {
  count = split($0, entries, ",")
  line = "   "
  for (t = 1; t < count; t++) {
    line = line " " ((turn == 1) ? "16'sd16384" : "16'sd0") ","
  }
  if (entries[count] ~ /[0-9]/) {
    line = line " " ((turn == 1) ? "16'sd16384" : "16'sd0")
  }
  print line
  turns += count - 1 + (entries[count] ~ /[0-9]/)
  next
}
inside && /\{16'sd|\{-16'sd/ {
  start = index($0, "'{")
  stop = index($0, "}")
  count = split(substr($0, start + 2, stop - start - 2), taps, ", ")
  line = substr($0, 1, start + 1)
  for (t = 1; t <= count; t++) {
    line = line ((t == 6 || t == 7) ? taps[t] : "16'sd0") ((t < count) ? ", " : "")
  }
  print line substr($0, stop)
  rows++
  next
}
inside && /^  \};/ { inside = 0 }
{ print }
END { if (rows != 156 || turns != 512) exit 1 }

# Objects of the generated C++ files that are mostly the testbench's processes
FNR == 1 {
  total[FILENAME] = 0
  process[FILENAME] = 0
}

# Coroutines of initial blocks and forked branches, and their split-off parts
/^[A-Za-z].*\) \{$/ { inside = ($0 ~ /__Vtiming__|__Vfork_/) }

{
  total[FILENAME] += length($0)
  if (inside) process[FILENAME] += length($0)
}

/^}$/ { inside = 0 }

END {
  for (file in total) {
    if (process[file] * 2 > total[file]) {
      sub(/.*\//, "", file)
      sub(/\.cpp$/, ".o", file)
      print file
    }
  }
}

# Top-level test sequence files

# Print each C++ file of which nine tenths is initial-block coroutines
function finish() {
  if (file != "" && total > 0 && initial >= 0.9 * total) print file
}

FNR == 1 {
  finish()
  file = FILENAME
  initial = 0
  total = 0
  name = ""
}

# Follow the function being defined
/^[A-Za-z].*\(.*\{$/ { name = $0 }

{
  if (name ~ /_eval_initial__/) initial += length($0)
  total += length($0)
}

END { finish() }

# =============================================================================
# drop_reset.awk : netlist copy with one register's reset tied off
# =============================================================================

# Usage: awk -v flop=NAME -f drop_reset.awk NETLIST > COPY. The register is
# the cell instance whose escaped name starts with NAME and a dollar sign.
# Exits 1 unless exactly one reset pin was tied off.

BEGIN {
  found = 0
  inside = 0
}

index($0, "\\" flop "$") > 0 && $0 ~ /\($/ {
  inside = 1
}

inside && /\.RESETN\(/ {
  sub(/\.RESETN\([^)]*\)/, ".RESETN(1'b1)")
  found++
}

{
  print
}

inside && /^ *\);/ {
  inside = 0
}

END {
  if (found != 1) {
    printf "drop_reset.awk: %d reset pins of %s tied off, expected 1\n", found, flop > "/dev/stderr"
    exit 1
  }
}

# One continuous assignment per output of each combinational Liberty cell
# Usage: awk -f dv/gate/liberty_comb.awk <liberty> ... > <models.v>
#
# Yosys would write a wire and an assignment for every gate inside a cell, and
# Verilator keeps each of them for every instance, so we write the function as
# one expression instead. The ASAP7 functions use only !, * and + besides
# parentheses, and any other character stops the script.

function finish_cell() {
  if (cell == "") return
  printf "module %s(%s);\n%s%sendmodule\n", cell, ports, declarations, assignments
  cell = ""
}

/^[ \t]*cell \(/ {
  finish_cell()
  cell = $0
  sub(/^[ \t]*cell \([ \t]*/, "", cell)
  sub(/[ \t]*\).*/, "", cell)
  ports = ""
  declarations = ""
  assignments = ""
  pin = ""
}

/^[ \t]*pin \(/ {
  pin = $0
  sub(/^[ \t]*pin \([ \t]*/, "", pin)
  sub(/[ \t]*\).*/, "", pin)
}

/^[ \t]*direction :/ && pin != "" {
  direction = $3
  sub(/;/, "", direction)
  if (direction != "input" && direction != "output") {
    print "liberty_comb: pin " pin " of " cell " is " direction > "/dev/stderr"
    failed = 1
    exit 1
  }
  ports = ports (ports == "" ? "" : ", ") pin
  declarations = declarations "  " direction " " pin ";\n"
}

/^[ \t]*function :/ && pin != "" {
  expression = $0
  sub(/^[ \t]*function :[ \t]*"/, "", expression)
  sub(/";[ \t]*$/, "", expression)
  if (expression ~ /[^A-Za-z0-9_()!*+ ]/) {
    print "liberty_comb: cannot read function " expression " of " cell > "/dev/stderr"
    failed = 1
    exit 1
  }
  gsub(/!/, "~", expression)
  gsub(/\*/, "\\&", expression)
  gsub(/\+/, "|", expression)
  assignments = assignments "  assign " pin " = " expression ";\n"
}

END {
  if (!failed) finish_cell()
}

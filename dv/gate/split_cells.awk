# Spreads the netlist's cell instances over numbered copies of each cell model
# Usage: awk -v group=<instances per copy> -v models=<cells.v> -v copies=<out.v> \
#   -f dv/gate/split_cells.awk <netlist.v> > <netlist with copies.v>
#
# Verilator 5.052 decides whether to inline each instance by walking the list
# of every instance of its module. With 97,000 XNOR2 cells in one module that
# step had run for over half an hour when we stopped it. With a few hundred
# instances per module name the walk is short. The copies are the library's
# own text under a new name, so nothing else changes.

BEGIN {
  if (group < 1 || models == "" || copies == "") {
    print "split_cells: set group, models and copies" > "/dev/stderr"
    exit 1
  }
  while ((getline line < models) > 0) {
    if (line ~ /^module /) {
      name = line
      sub(/^module /, "", name)
      sub(/\(.*/, "", name)
      text[name] = ""
    }
    if (name != "") text[name] = text[name] line "\n"
    if (line ~ /^endmodule/) name = ""
  }
  close(models)
}

$1 ~ /_ASAP7_75t_R$/ && $1 in text {
  cell = $1
  number = count[cell]++
  copy = cell "__" int(number / group)
  sub(cell, copy)
}

{ print }

END {
  for (cell in count) {
    for (index_copy = 0; index_copy <= int((count[cell] - 1) / group); index_copy++) {
      body = text[cell]
      sub("^module " cell "\\(", "module " cell "__" index_copy "(", body)
      printf "%s", body > copies
    }
  }
  close(copies)
}

# =============================================================================
# reset_harness.awk : reset-from-unknown testbench for a unit netlist
# =============================================================================

# Reads the port declarations of module top in a netlist and writes
# tb_reset, which holds every input at zero, starts the netlist from unknown
# state, and checks that each control output is known in reset and after
# it. Control outputs are those of one bit and those named as handshakes,
# requests, interrupts, status, banks or configuration. A request payload
# (read_req, context_req) is data that its valid qualifies, and is not one.

function control(name, width) {
  return width == 1 ||
         name ~ /(valid|ready|request|irq|busy|done|clear|flush|error|stat|idle|quiet|fresh|bank)/ ||
         name ~ /(^|_)[br]resp$/ ||
         name ~ /(cfg|programs|class_start|globals|block_time)/
}

$1 == "module" {
  inside = ($2 == top || index($2, top "(") == 1)
}

$1 == "endmodule" {
  inside = 0
}

inside && /^[ \t]*(input|output)[ \t]/ {
  line = $0

  # A declaration of several names or over several lines is refused, since
  # only its last name would be read
  if (line !~ /;/ || line ~ /,[^;]*;/) {
    printf "reset_harness: declaration not of one name on one line: %s\n", line > "/dev/stderr"
    unparsed++
    next
  }

  sub(/;.*/, "", line)
  direction = $1
  width = 1
  range = ""
  if (match(line, /\[[0-9]+:[0-9]+\]/)) {
    range = substr(line, RSTART, RLENGTH)
    split(substr(range, 2, length(range) - 2), bounds, ":")
    width = bounds[1] - bounds[2] + 1
  }
  name = $NF
  sub(/;$/, "", name)
  names[++count] = name
  directions[count] = direction
  ranges[count] = range
  widths[count] = width
}

END {
  if (unparsed > 0)
    exit 1

  # A netlist whose module or control outputs were not found checks nothing
  controls = 0
  for (index_ = 1; index_ <= count; index_++)
    if (directions[index_] == "output" && control(names[index_], widths[index_])) controls++
  if (controls == 0) {
    printf "reset_harness: no control output of module %s\n", top > "/dev/stderr"
    exit 1
  }

  print "// ============================================================================="
  print "// tb_reset.sv : control outputs known from reset, written by reset_harness.awk"
  print "// ============================================================================="
  print ""
  print "module tb_reset;"
  print ""
  print "  logic clk = 1'b0;"
  print "  logic rst_n = 1'b0;"
  for (index_ = 1; index_ <= count; index_++) {
    if (names[index_] == "clk" || names[index_] == "rst_n") continue
    if (directions[index_] == "input")
      printf "  logic %s %s = '0;\n", ranges[index_], names[index_]
    else
      printf "  wire %s %s;\n", ranges[index_], names[index_]
  }
  print ""
  print "  always #1 clk = !clk;"
  print ""
  printf "  %s dut (.*);\n", top
  print ""
  print "  int unsigned failures = 0;"
  print ""
  print "  task automatic check(string phase);"
  for (index_ = 1; index_ <= count; index_++) {
    if (directions[index_] != "output" || !control(names[index_], widths[index_])) continue
    printf "    if ($isunknown(%s)) begin\n", names[index_]
    printf "      $display(\"FAIL: %s unknown %%s\", phase);\n", names[index_]
    print  "      failures++;"
    print  "    end"
  }
  print "  endtask"
  print ""
  print "  initial begin"
  print "    repeat (8) @(negedge clk);"
  print "    check(\"in reset\");"
  print "    rst_n = 1'b1;"
  print "    repeat (4) begin"
  print "      @(negedge clk);"
  print "      check(\"after reset\");"
  print "    end"
  print "    if (failures == 0) $display(\"PASS\");"
  print "    else $error(\"%0d unknown control outputs\", failures);"
  print "    $finish;"
  print "  end"
  print ""
  print "endmodule"
}

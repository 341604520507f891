# Proof that every generated cell model matches yosys's reading of the Liberty
yosys -import

read_liberty -ignore_miss_func {*}$::env(FMG_CELL_LIBS)
set liberty_cells [tee -q -s result.string select -list-mod =*]
foreach cell $liberty_cells {
  yosys rename $cell ${cell}_liberty
}

read_verilog $::env(FMG_CELLS)
yosys proc

# A failed proof stops yosys with an error, so reaching the end means all
# passed. Clocks, sets and clears become plain inputs under clk2fflogic, so
# the proof also covers their order within a cycle.
set proved 0
foreach cell $liberty_cells {
  if { [tee -q -s result.string select -list-mod =$cell] eq "" } {
    continue
  }
  miter -equiv -flatten -make_assert ${cell}_liberty $cell miter_$cell
  clk2fflogic miter_$cell
  sat -verify -prove-asserts -tempinduct -set-init-zero miter_$cell
  incr proved
}

if { $proved == 0 } {
  error "no cell model found"
}
puts "INFO: $proved cell models proved against the Liberty functions"

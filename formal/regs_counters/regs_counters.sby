[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
prove: read_slang --top fmg_regs_counters_formal fmg_pkg.sv fmg_ram_1r1w.sv fmg_regs_counters.sv fmg_regs_counters_formal.sv
cover: read_slang --top fmg_regs_counters_formal fmg_pkg.sv fmg_ram_1r1w.sv fmg_regs_counters.sv fmg_regs_counters_formal.sv
prep -top fmg_regs_counters_formal
flatten
memory_map
opt -fast
simplemap
opt_clean

[files]
../../rtl/fmg_pkg.sv
../../rtl/fmg_ram_1r1w.sv
../../rtl/fmg_regs_counters.sv
fmg_regs_counters_formal.sv

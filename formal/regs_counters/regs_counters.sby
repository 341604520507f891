[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang --top fmg_regs_counters_formal fmg_pkg.sv fmg_regs_counters.sv fmg_regs_counters_formal.sv
prep -top fmg_regs_counters_formal

[files]
../../rtl/fmg_pkg.sv
../../rtl/fmg_regs_counters.sv
fmg_regs_counters_formal.sv

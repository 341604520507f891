[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top fmg_history_formal fmg_pkg.sv fmg_ram_sp.sv fmg_history.sv fmg_history_formal.sv
prep -top fmg_history_formal
flatten
opt_clean
memory_map
opt -fast
simplemap
opt_clean

[files]
../../rtl/fmg_pkg.sv
../../rtl/fmg_ram_sp.sv
../../rtl/fmg_history.sv
fmg_history_formal.sv

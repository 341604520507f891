[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top fmg_fft_reorder_formal fmg_pkg.sv fmg_ram_sp.sv fmg_fft_reorder.sv fmg_fft_reorder_formal.sv
prep -top fmg_fft_reorder_formal
flatten
memory_map
opt -fast
simplemap
opt_clean

[files]
../../rtl/fmg_pkg.sv
../../rtl/fmg_ram_sp.sv
../../rtl/fmg_fft_reorder.sv
fmg_fft_reorder_formal.sv

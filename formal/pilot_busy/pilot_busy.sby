[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 80

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top fmg_pilot_busy_formal fmg_pkg.sv fmg_chan_pkg.sv fmg_ram_1r1w.sv fmg_recip.sv fmg_chan_vector.sv fmg_chan_apply.sv fmg_chan_pilot.sv fmg_pilot_busy_formal.sv
prep -top fmg_pilot_busy_formal
flatten
memory_map
opt -fast
simplemap
opt_clean

[files]
../../rtl/fmg_pkg.sv
../../rtl/fmg_chan_pkg.sv
../../rtl/fmg_ram_1r1w.sv
../../rtl/fmg_recip.sv
../../rtl/fmg_chan_vector.sv
../../rtl/fmg_chan_apply.sv
../../rtl/fmg_chan_pilot.sv
fmg_pilot_busy_formal.sv

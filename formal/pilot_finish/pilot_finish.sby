[tasks]
count
prove
cover

[options]
count: mode prove
prove: mode prove
cover: mode cover
cover: depth 80

[engines]
count: smtbmc yices
prove: abc pdr
cover: smtbmc yices

[script]
count: read_slang --top fmg_pilot_finish_formal fmg_pkg.sv fmg_chan_pkg.sv fmg_ram_1r1w.sv fmg_recip.sv fmg_chan_vector.sv fmg_chan_apply.sv fmg_chan_pilot.sv fmg_pilot_finish_formal.sv
prove: read_slang -DCOUNT_PROVED --top fmg_pilot_finish_formal fmg_pkg.sv fmg_chan_pkg.sv fmg_ram_1r1w.sv fmg_recip.sv fmg_chan_vector.sv fmg_chan_apply.sv fmg_chan_pilot.sv fmg_pilot_finish_formal.sv
cover: read_slang --top fmg_pilot_finish_formal fmg_pkg.sv fmg_chan_pkg.sv fmg_ram_1r1w.sv fmg_recip.sv fmg_chan_vector.sv fmg_chan_apply.sv fmg_chan_pilot.sv fmg_pilot_finish_formal.sv
prep -top fmg_pilot_finish_formal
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
fmg_pilot_finish_formal.sv

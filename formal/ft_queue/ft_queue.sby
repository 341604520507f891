[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top fmg_ft_queue_formal fmg_pkg.sv fmg_ram_1r1w.sv fmg_ft_queue.sv fmg_ft_queue_formal.sv
prep -top fmg_ft_queue_formal
flatten
memory_map
opt -fast
simplemap
opt_clean

[files]
../../rtl/fmg_pkg.sv
../../rtl/fmg_ram_1r1w.sv
../../rtl/fmg_ft_queue.sv
fmg_ft_queue_formal.sv

[tasks]
count
order
data
cover

[options]
count: mode prove
order: mode prove
data: mode bmc
data: depth 14
cover: mode cover
cover: depth 24

[engines]
count: abc pdr
order: abc pdr
data: smtbmc yices
cover: smtbmc yices

[script]
count: read_slang --top fmg_ingress_formal fmg_pkg.sv fmg_ram_1r1w.sv fmg_ingress.sv fmg_ingress_formal.sv
order: read_slang --top fmg_ingress_formal -G SLOTS=1 fmg_pkg.sv fmg_ram_1r1w.sv fmg_ingress.sv fmg_ingress_formal.sv
data: read_slang --top fmg_ingress_formal -G VALUES=1 fmg_pkg.sv fmg_ram_1r1w.sv fmg_ingress.sv fmg_ingress_formal.sv
cover: read_slang --top fmg_ingress_formal -G SLOTS=1 -G VALUES=1 fmg_pkg.sv fmg_ram_1r1w.sv fmg_ingress.sv fmg_ingress_formal.sv
prep -top fmg_ingress_formal
flatten
memory_map
opt -fast
simplemap
opt_clean

[files]
../../rtl/fmg_pkg.sv
../../rtl/fmg_ram_1r1w.sv
../../rtl/fmg_ingress.sv
fmg_ingress_formal.sv

[tasks]
stable
records
frames
cover

[options]
stable: mode prove
stable: depth 4
records: mode bmc
records: depth 14
frames: mode bmc
frames: depth 16
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
stable: read_slang --top fmg_out_buf_formal -G RECORDS=0 -G FRAMES=0 fmg_pkg.sv fmg_ram_1r1w.sv fmg_out_buf.sv fmg_out_buf_formal.sv
records: read_slang --top fmg_out_buf_formal -G FRAMES=0 -G RECORD_DATA=2 -G CHECKED_DATA_W=16 fmg_pkg.sv fmg_ram_1r1w.sv fmg_out_buf.sv fmg_out_buf_formal.sv
frames: read_slang --top fmg_out_buf_formal -G RECORDS=0 -G RECORD_DATA=2 fmg_pkg.sv fmg_ram_1r1w.sv fmg_out_buf.sv fmg_out_buf_formal.sv
cover: read_slang --top fmg_out_buf_formal -G RECORD_DATA=2 -G CHECKED_DATA_W=16 fmg_pkg.sv fmg_ram_1r1w.sv fmg_out_buf.sv fmg_out_buf_formal.sv
prep -top fmg_out_buf_formal
memory_map c:*header_q

[files]
../../rtl/fmg_pkg.sv
../../rtl/fmg_ram_1r1w.sv
../../rtl/fmg_out_buf.sv
fmg_out_buf_formal.sv

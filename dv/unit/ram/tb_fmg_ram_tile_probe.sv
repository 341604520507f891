// Bound into every macro model to count the tiles a wrapper builds
module tb_fmg_ram_tile_probe #(
    parameter int unsigned KIND = 0
) ();

  initial tb_fmg_ram_pkg::add_tile($sformatf("%m"), KIND);

endmodule

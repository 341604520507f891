// RAM wrappers with ASAP7 macros against their behavioural models
module tb_fmg_ram;

  import tb_fmg_ram_pkg::*;

  localparam int unsigned CYCLES = 50000;

  // Single-port shapes, each with and without the read hold. Every kind the
  // wrapper can pick appears alone and tiled in both directions, most with
  // padding. 64x256 never wins against 64x21, so it has no shape here.
  localparam int NUM_SP = 18;

  function automatic shape_t sp_shape(int index);
    case (index)
      0: return '{width: 193, depth: 129, kind: 0};
      1: return '{width: 385, depth: 385, kind: 0};
      2: return '{width: 39, depth: 897, kind: 1};
      3: return '{width: 40, depth: 3969, kind: 1};
      4: return '{width: 17, depth: 241, kind: 2};
      5: return '{width: 69, depth: 385, kind: 2};
      6: return '{width: 33, depth: 129, kind: 3};
      7: return '{width: 65, depth: 257, kind: 3};
      8: return '{width: 41, depth: 100, kind: 4};
      9: return '{width: 103, depth: 129, kind: 4};
      10: return '{width: 21, depth: 257, kind: 6};
      11: return '{width: 35, depth: 129, kind: 6};
      12: return '{width: 1, depth: 4097, kind: 6};
      13: return '{width: 24, depth: 171, kind: 7};
      14: return '{width: 65, depth: 65, kind: 7};
      15: return '{width: 27, depth: 152, kind: 8};
      16: return '{width: 76, depth: 129, kind: 8};
      default: return '{width: 16, depth: 256, kind: KIND_NONE};
    endcase
  endfunction

  // Two-port shapes
  localparam int NUM_RF = 8;

  function automatic shape_t rf_shape(int index);
    case (index)
      0: return '{width: 64, depth: 65, kind: 10};
      1: return '{width: 65, depth: 129, kind: 10};
      2: return '{width: 17, depth: 241, kind: 10};
      3: return '{width: 82, depth: 50, kind: 11};
      4: return '{width: 128, depth: 33, kind: 11};
      5: return '{width: 138, depth: 30, kind: 12};
      6: return '{width: 241, depth: 17, kind: 12};
      default: return '{width: 64, depth: 64, kind: KIND_NONE};
    endcase
  endfunction

  // Probes in every macro model
  bind fakeram7_256x256 tb_fmg_ram_tile_probe #(.KIND(0)) u_probe ();
  bind fakeram7_2048x39 tb_fmg_ram_tile_probe #(.KIND(1)) u_probe ();
  bind fakeram7_256x32 tb_fmg_ram_tile_probe #(.KIND(2)) u_probe ();
  bind fakeram7_256x34 tb_fmg_ram_tile_probe #(.KIND(3)) u_probe ();
  bind fakeram7_128x64 tb_fmg_ram_tile_probe #(.KIND(4)) u_probe ();
  bind fakeram7_64x256 tb_fmg_ram_tile_probe #(.KIND(5)) u_probe ();
  bind fakeram7_64x21 tb_fmg_ram_tile_probe #(.KIND(6)) u_probe ();
  bind fakeram7_64x25 tb_fmg_ram_tile_probe #(.KIND(7)) u_probe ();
  bind fakeram7_64x28 tb_fmg_ram_tile_probe #(.KIND(8)) u_probe ();
  bind fakeregfile_128x64 tb_fmg_ram_tile_probe #(.KIND(10)) u_probe ();
  bind fakeregfile_64x64 tb_fmg_ram_tile_probe #(.KIND(11)) u_probe ();
  bind fakeregfile_32x46 tb_fmg_ram_tile_probe #(.KIND(12)) u_probe ();

  logic clk = 1'b0;

  always #5 clk = !clk;

  logic        sp_finished[NUM_SP] [2];
  int unsigned sp_errors  [NUM_SP] [2];
  logic        rf_finished[NUM_RF];
  int unsigned rf_errors  [NUM_RF];

  for (genvar i = 0; i < NUM_SP; i++) begin : g_sp
    for (genvar hold = 0; hold < 2; hold++) begin : g_hold
      tb_fmg_ram_sp_pair #(
          .WIDTH    (sp_shape(i).width),
          .DEPTH    (sp_shape(i).depth),
          .HOLD_READ(hold[0]),
          .KIND     (sp_shape(i).kind),
          .SEED     (2 * i + hold + 1),
          .CYCLES   (CYCLES)
      ) u_pair (
          .clk     (clk),
          .finished(sp_finished[i][hold]),
          .errors  (sp_errors[i][hold])
      );
    end
  end

  for (genvar i = 0; i < NUM_RF; i++) begin : g_rf
    tb_fmg_ram_1r1w_pair #(
        .WIDTH (rf_shape(i).width),
        .DEPTH (rf_shape(i).depth),
        .KIND  (rf_shape(i).kind),
        .SEED  (100 + i),
        .CYCLES(CYCLES)
    ) u_pair (
        .clk     (clk),
        .finished(rf_finished[i]),
        .errors  (rf_errors[i])
    );
  end

  // Verdicts once every pair is through
  initial begin
    int unsigned sp_total;
    int unsigned rf_total;
    logic        all_finished;

    do begin
      @(posedge clk);
      all_finished = 1'b1;
      for (int i = 0; i < NUM_SP; i++) begin
        all_finished &= sp_finished[i][0] && sp_finished[i][1];
      end
      for (int i = 0; i < NUM_RF; i++) begin
        all_finished &= rf_finished[i];
      end
    end while (!all_finished);

    sp_total = 0;
    rf_total = 0;
    for (int i = 0; i < NUM_SP; i++) begin
      sp_total += sp_errors[i][0] + sp_errors[i][1];
    end
    for (int i = 0; i < NUM_RF; i++) begin
      rf_total += rf_errors[i];
    end
    if (sp_total == 0) $display("PASS: ram_sp_macros");
    else $display("FAIL: ram_sp_macros %0d errors", sp_total);
    if (rf_total == 0) $display("PASS: ram_1r1w_macros");
    else $display("FAIL: ram_1r1w_macros %0d errors", rf_total);
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * (2 * CYCLES + 10000));
    $display("FAIL: ram_sp_macros watchdog");
    $display("FAIL: ram_1r1w_macros watchdog");
    $finish;
  end

endmodule

// Two-port RAM wrapper, one read and one write port
//
// By default this is a behavioural array. With FMG_ASAP7_MACROS defined,
// an array over MACRO_MIN_BITS is tiled from one kind of ASAP7 register-file
// macro, side by side for wide words and stacked for deep ones, picking the
// kind whose tiles take the least floor area with their placement halo.
module fmg_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_address,
    output logic [ WIDTH-1:0] read_data,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_address,
    input  logic [ WIDTH-1:0] write_data
);

  // Macro kinds
  localparam int unsigned MACRO_MIN_BITS = 4097;
  localparam int unsigned NUM_KINDS = 3;

  typedef enum int unsigned {
    KIND_128X64 = 0,
    KIND_64X64  = 1,
    KIND_32X46  = 2
  } macro_kind_e;

  function automatic int unsigned kind_width(int unsigned kind);
    return (kind == KIND_32X46) ? 46 : 64;
  endfunction

  function automatic int unsigned kind_depth(int unsigned kind);
    case (kind)
      KIND_128X64: return 128;
      KIND_64X64: return 64;
      default: return 32;
    endcase
  endfunction

  // Footprint in um^2 with a 2 um halo on every side
  function automatic int unsigned kind_footprint(int unsigned kind);
    case (kind)
      KIND_128X64: return 465;
      KIND_64X64: return 396;
      default: return 210;
    endcase
  endfunction

  function automatic int unsigned tile_count(int unsigned kind);
    return ((WIDTH + kind_width(kind) - 1) / kind_width(kind)) *
        ((DEPTH + kind_depth(kind) - 1) / kind_depth(kind));
  endfunction

  function automatic int unsigned best_kind();
    int unsigned best = 0;
    for (int unsigned kind = 1; kind < NUM_KINDS; kind++) begin
      if (tile_count(kind) * kind_footprint(kind) < tile_count(best) * kind_footprint(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

`ifdef FMG_ASAP7_MACROS
  localparam bit MACROS_ENABLED = 1'b1;
`else
  localparam bit MACROS_ENABLED = 1'b0;
`endif
  localparam bit USE_MACRO = MACROS_ENABLED && (WIDTH * DEPTH >= MACRO_MIN_BITS);

  if (USE_MACRO) begin : g_macro
    localparam int unsigned KIND = best_kind();
    localparam int unsigned TILE_W = kind_width(KIND);
    localparam int unsigned TILE_D = kind_depth(KIND);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_D);
    localparam int unsigned COLS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int unsigned ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned WIDE_W = COLS * TILE_W;

    // Address split
    logic [TILE_ADDR_W-1:0] tile_read_address;
    logic [TILE_ADDR_W-1:0] tile_write_address;
    logic [      ROW_W-1:0] read_row;
    logic [      ROW_W-1:0] write_row;

    if (ROWS > 1) begin : g_stacked
      assign tile_read_address = read_address[TILE_ADDR_W-1:0];
      assign tile_write_address = write_address[TILE_ADDR_W-1:0];
      assign read_row = ROW_W'(read_address[ADDR_W-1:TILE_ADDR_W]);
      assign write_row = ROW_W'(write_address[ADDR_W-1:TILE_ADDR_W]);
    end else begin : g_single
      assign tile_read_address = TILE_ADDR_W'(read_address);
      assign tile_write_address = TILE_ADDR_W'(write_address);
      assign read_row = '0;
      assign write_row = '0;
    end

    // Tiles
    logic [WIDE_W-1:0] wide_write_data;
    logic [WIDE_W-1:0] row_read_data[ROWS];

    assign wide_write_data = WIDE_W'(write_data);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_read_enable;
      logic row_write_enable;

      assign row_read_enable  = read_enable && (read_row == ROW_W'(r));
      assign row_write_enable = write_enable && (write_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [TILE_W-1:0] tile_write_data;
        logic [TILE_W-1:0] tile_read_data;

        assign tile_write_data = wide_write_data[c*TILE_W+:TILE_W];
        assign row_read_data[r][c*TILE_W+:TILE_W] = tile_read_data;

        if (KIND == KIND_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_read_enable),
              .raddr_in (tile_read_address),
              .rdata_out(tile_read_data),
              .wclk     (clk),
              .wen_in   (row_write_enable),
              .waddr_in (tile_write_address),
              .wdata_in (tile_write_data),
              .wmask_in ('1)
          );
        end else if (KIND == KIND_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_read_enable),
              .raddr_in (tile_read_address),
              .rdata_out(tile_read_data),
              .wclk     (clk),
              .wen_in   (row_write_enable),
              .waddr_in (tile_write_address),
              .wdata_in (tile_write_data),
              .wmask_in ('1)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (row_read_enable),
              .raddr_in (tile_read_address),
              .rdata_out(tile_read_data),
              .wclk     (clk),
              .wen_in   (row_write_enable),
              .waddr_in (tile_write_address),
              .wdata_in (tile_write_data),
              .wmask_in ('1)
          );
        end
      end
    end

    // Read select
    // The register-file macros hold their output between reads, so only the
    // row of the last read is kept here.
    logic [ ROW_W-1:0] read_row_q;

    // The padding bits of the last tile column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WIDE_W-1:0] selected_data;
    /* verilator lint_on UNUSEDSIGNAL */

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_row_q <= read_row;
      end
    end

    assign selected_data = row_read_data[read_row_q];
    assign read_data = selected_data[WIDTH-1:0];

  end else begin : g_model
    // A read of the address being written returns the old word, as the
    // register-file macros do, so callers must not rely on write-through.
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= memory[read_address];
      end
    end
  end

endmodule

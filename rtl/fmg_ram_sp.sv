// Single-port RAM wrapper, one access a cycle, no write mask
//
// By default this is a behavioural array. With FMG_ASAP7_MACROS defined,
// an array over MACRO_MIN_BITS is tiled from one kind of ASAP7 fakeram
// macro, side by side for wide words and stacked for deep ones, picking the
// kind whose tiles take the least floor area with their placement halo.
// HOLD_READ keeps read data until the next read. Without it, read data is
// valid only in the cycle after a read, as the macros give it.
module fmg_ram_sp #(
    parameter  int unsigned WIDTH     = 32,
    parameter  int unsigned DEPTH     = 256,
    parameter  bit          HOLD_READ = 1'b1,
    localparam int unsigned ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] address,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

  // Macro kinds
  localparam int unsigned MACRO_MIN_BITS = 4097;
  localparam int unsigned NUM_KINDS = 9;

  typedef enum int unsigned {
    KIND_256X256 = 0,
    KIND_2048X39 = 1,
    KIND_256X32  = 2,
    KIND_256X34  = 3,
    KIND_128X64  = 4,
    KIND_64X256  = 5,
    KIND_64X21   = 6,
    KIND_64X25   = 7,
    KIND_64X28   = 8
  } macro_kind_e;

  function automatic int unsigned kind_width(int unsigned kind);
    case (kind)
      KIND_256X256: return 256;
      KIND_2048X39: return 39;
      KIND_256X32:  return 32;
      KIND_256X34:  return 34;
      KIND_128X64:  return 64;
      KIND_64X256:  return 256;
      KIND_64X21:   return 21;
      KIND_64X25:   return 25;
      default:      return 28;
    endcase
  endfunction

  function automatic int unsigned kind_depth(int unsigned kind);
    case (kind)
      KIND_256X256, KIND_256X32, KIND_256X34: return 256;
      KIND_2048X39: return 2048;
      KIND_128X64: return 128;
      default: return 64;
    endcase
  endfunction

  // Footprint in um^2 with a 2 um halo on every side
  function automatic int unsigned kind_footprint(int unsigned kind);
    case (kind)
      KIND_256X256: return 3278;
      KIND_2048X39: return 4151;
      KIND_256X32:  return 569;
      KIND_256X34:  return 595;
      KIND_128X64:  return 530;
      KIND_64X256:  return 1892;
      KIND_64X21:   return 145;
      KIND_64X25:   return 171;
      default:      return 186;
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
    logic [TILE_ADDR_W-1:0] tile_address;
    logic [      ROW_W-1:0] row;

    if (ROWS > 1) begin : g_stacked
      assign tile_address = address[TILE_ADDR_W-1:0];
      assign row = ROW_W'(address[ADDR_W-1:TILE_ADDR_W]);
    end else begin : g_single
      assign tile_address = TILE_ADDR_W'(address);
      assign row = '0;
    end

    // Tiles
    logic [WIDE_W-1:0] wide_write_data;
    logic [WIDE_W-1:0] row_read_data[ROWS];

    assign wide_write_data = WIDE_W'(write_data);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_enable;

      assign row_enable = enable && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [TILE_W-1:0] tile_write_data;
        logic [TILE_W-1:0] tile_read_data;

        assign tile_write_data = wide_write_data[c*TILE_W+:TILE_W];
        assign row_read_data[r][c*TILE_W+:TILE_W] = tile_read_data;

        if (KIND == KIND_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(tile_address),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
          );
        end else if (KIND == KIND_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(tile_address),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
          );
        end else if (KIND == KIND_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(tile_address),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
          );
        end else if (KIND == KIND_256X34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(tile_address),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
          );
        end else if (KIND == KIND_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(tile_address),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
          );
        end else if (KIND == KIND_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(tile_address),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
          );
        end else if (KIND == KIND_64X21) begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(tile_address),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
          );
        end else if (KIND == KIND_64X25) begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(tile_address),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
          );
        end else begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(tile_address),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
          );
        end
      end
    end

    // Read select
    logic [ ROW_W-1:0] read_row_q;
    // The padding bits of the last tile column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WIDE_W-1:0] selected_data;
    /* verilator lint_on UNUSEDSIGNAL */

    always_ff @(posedge clk) begin
      if (enable && !write) begin
        read_row_q <= row;
      end
    end

    assign selected_data = row_read_data[read_row_q];

    if (HOLD_READ) begin : g_hold
      // The macros drive no defined data in cycles without a read, so we keep
      // the last word ourselves to match the behavioural model. read_q needs
      // no reset because it is rewritten every cycle.
      logic             read_q;
      logic [WIDTH-1:0] hold_q;

      always_ff @(posedge clk) begin
        read_q <= enable && !write;
      end

      always_ff @(posedge clk) begin
        if (read_q) begin
          hold_q <= selected_data[WIDTH-1:0];
        end
      end

      assign read_data = read_q ? selected_data[WIDTH-1:0] : hold_q;
    end else begin : g_direct
      assign read_data = selected_data[WIDTH-1:0];
    end

  end else begin : g_model
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (enable && write) begin
        memory[address] <= write_data;
      end
    end

    if (HOLD_READ) begin : g_hold
      always_ff @(posedge clk) begin
        if (enable && !write) begin
          read_data <= memory[address];
        end
      end
    end else begin : g_direct
      // Read data is unknown after a cycle without an access and is the old
      // word after a write, as at the macro pins, so that a user relying on
      // held data fails in simulation.
      always_ff @(posedge clk) begin
        if (enable) begin
          read_data <= memory[address];
        end else begin
          read_data <= 'x;
        end
      end
    end
  end

endmodule

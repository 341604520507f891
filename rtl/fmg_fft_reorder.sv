// Ping-pong reorder buffer from the FFT's digit-reversed order to natural
// bin order. A window is written into one bank while the previous window is
// read from the other, and the read of a window starts on the cycle after
// its last write, so each bank is only ever written or read in a cycle.
module fmg_fft_reorder
  import fmg_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_first,
    input  cplx18_t             in_value,
    output logic                out_valid,
    output logic                out_first,
    output logic                out_last,
    output logic    [BIN_W-1:0] out_bin,
    output cplx18_t             out_value
);

  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned VALUE_W = $bits(cplx18_t);
  localparam logic [BIN_W-1:0] LAST_BIN = BIN_W'(FFT_N - 1);

  logic    [    BIN_W-1:0] write_position;
  logic    [    BIN_W-1:0] write_position_q;
  logic                    write_active_q;
  logic                    writing;
  logic                    write_bank;
  logic                    write_bank_q;
  logic                    write_done;
  logic    [    BIN_W-1:0] write_address;

  logic    [    BIN_W-1:0] read_position_q;
  logic                    read_active_q;
  logic                    read_bank_q;
  logic                    read_bank_q1;

  logic    [NUM_BANKS-1:0] bank_enable;
  logic    [NUM_BANKS-1:0] bank_write;
  logic    [    BIN_W-1:0] bank_address     [NUM_BANKS];
  cplx18_t                 bank_data        [NUM_BANKS];

  // Write side
  assign write_position = in_first ? '0 : write_position_q;
  assign writing        = in_first || write_active_q;
  assign write_bank     = in_first ? !write_bank_q : write_bank_q;
  assign write_done     = writing && write_position == LAST_BIN;

  // Bin 4*k1 + k2 leaves the butterflies at position 4*rev6(k1) + rev2(k2)
  always_comb begin
    for (int b = 0; b < 6; b++) begin
      write_address[2+b] = write_position[7-b];
    end
    write_address[1] = write_position[0];
    write_address[0] = write_position[1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_position_q <= '0;
      write_active_q   <= 1'b0;
      write_bank_q     <= 1'b0;
    end else begin
      if (writing) begin
        write_position_q <= write_position + 1'b1;
      end
      if (in_first || write_done) begin
        write_active_q <= !write_done;
      end
      if (in_first) begin
        write_bank_q <= write_bank;
      end
    end
  end

  // Read side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_position_q <= '0;
      read_active_q   <= 1'b0;
      read_bank_q     <= 1'b0;
      read_bank_q1    <= 1'b0;
      out_valid       <= 1'b0;
      out_first       <= 1'b0;
      out_last        <= 1'b0;
      out_bin         <= '0;
    end else begin
      if (write_done) begin
        read_position_q <= '0;
        read_bank_q     <= write_bank;
      end else if (read_active_q) begin
        read_position_q <= read_position_q + 1'b1;
      end
      if (write_done || (read_active_q && read_position_q == LAST_BIN)) begin
        read_active_q <= write_done;
      end
      read_bank_q1 <= read_bank_q;
      out_valid    <= read_active_q;
      out_first    <= read_active_q && read_position_q == '0;
      out_last     <= read_active_q && read_position_q == LAST_BIN;
      if (read_active_q) begin
        out_bin <= read_position_q;
      end
    end
  end

  // Banks
  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_bank
    assign bank_write[k]   = writing && write_bank == k[0];
    assign bank_enable[k]  = bank_write[k] || (read_active_q && read_bank_q == k[0]);
    assign bank_address[k] = bank_write[k] ? write_address : read_position_q;

    fmg_ram_sp #(
        .WIDTH    (VALUE_W),
        .DEPTH    (FFT_N),
        .HOLD_READ(1'b0)
    ) u_bank (
        .clk       (clk),
        .enable    (bank_enable[k]),
        .write     (bank_write[k]),
        .address   (bank_address[k]),
        .write_data(in_value),
        .read_data (bank_data[k])
    );
  end

  assign out_value = bank_data[read_bank_q1];

endmodule

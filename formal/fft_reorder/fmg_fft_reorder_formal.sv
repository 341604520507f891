// Formal harness for fmg_fft_reorder
//
// We follow the windows at the two bank RAM ports. Every sample must be
// written to its natural bin in the bank of its window, that bank must not be
// written again until the window has been read out in bin order, and the
// output must show each window as 256 bins in a row, two cycles after its
// last sample.
module fmg_fft_reorder_formal
  import fmg_pkg::*;
(
    input logic    clk,
    input logic    in_first,
    input cplx18_t in_value
);

  localparam int unsigned NUM_BANKS = 2;
  localparam logic [BIN_W-1:0] LAST_BIN = BIN_W'(FFT_N - 1);

  // Reset in the first cycle only
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Design under test
  logic                out_valid;
  logic                out_first;
  logic                out_last;
  logic    [BIN_W-1:0] out_bin;
  cplx18_t             out_value;

  fmg_fft_reorder u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_first (in_first),
      .in_value (in_value),
      .out_valid(out_valid),
      .out_first(out_first),
      .out_last (out_last),
      .out_bin  (out_bin),
      .out_value(out_value)
  );

  // Natural bin of a position in the digit-reversed input order
  function automatic logic [BIN_W-1:0] natural_bin(logic [BIN_W-1:0] position);
    logic [BIN_W-1:0] bin;
    for (int i = 0; i < 6; i++) begin
      bin[2+i] = position[7-i];
    end
    bin[1] = position[0];
    bin[0] = position[1];
    return bin;
  endfunction

  // Input windows: 256 samples a cycle apart, the next one at any later cycle
  logic             in_active_q;
  logic [BIN_W-1:0] in_position_q;
  logic             in_write;
  logic [BIN_W-1:0] in_position;
  logic             in_done;

  m_window_whole :
  assume property (@(posedge clk) !rst_n || !(in_first && in_active_q));

  assign in_write    = in_first || in_active_q;
  assign in_position = in_first ? '0 : in_position_q;
  assign in_done     = in_write && in_position == LAST_BIN;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_active_q   <= 1'b0;
      in_position_q <= '0;
    end else begin
      if (in_write) begin
        in_position_q <= in_position + 1'b1;
      end
      if (in_first || in_done) begin
        in_active_q <= !in_done;
      end
    end
  end

  // Bank RAM ports
  logic [NUM_BANKS-1:0] bank_write;
  logic [NUM_BANKS-1:0] bank_read;
  logic [    BIN_W-1:0] bank_address[NUM_BANKS];

  assign bank_write[0]   = u_dut.g_bank[0].u_bank.enable && u_dut.g_bank[0].u_bank.write;
  assign bank_read[0]    = u_dut.g_bank[0].u_bank.enable && !u_dut.g_bank[0].u_bank.write;
  assign bank_address[0] = u_dut.g_bank[0].u_bank.address;
  assign bank_write[1]   = u_dut.g_bank[1].u_bank.enable && u_dut.g_bank[1].u_bank.write;
  assign bank_read[1]    = u_dut.g_bank[1].u_bank.enable && !u_dut.g_bank[1].u_bank.write;
  assign bank_address[1] = u_dut.g_bank[1].u_bank.address;

  // Bank of the window being written, and of the window before it
  logic window_bank_q;
  logic window_bank;
  logic write_bank;
  logic first_window_q;

  assign write_bank  = bank_write[1];
  assign window_bank = in_first ? write_bank : window_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_bank_q  <= 1'b0;
      first_window_q <= 1'b1;
    end else if (in_first) begin
      window_bank_q  <= write_bank;
      first_window_q <= 1'b0;
    end
  end

  // Read model: the window just written is read in bin order from the next cycle
  logic             read_active_q;
  logic [BIN_W-1:0] read_position_q;
  logic             read_bank_q;
  logic             read_done;

  assign read_done = read_active_q && read_position_q == LAST_BIN;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active_q   <= 1'b0;
      read_position_q <= '0;
      read_bank_q     <= 1'b0;
    end else begin
      if (in_done) begin
        read_active_q   <= 1'b1;
        read_position_q <= '0;
        read_bank_q     <= window_bank;
      end else if (read_active_q) begin
        read_active_q   <= !read_done;
        read_position_q <= read_position_q + 1'b1;
      end
    end
  end

  // Each sample goes to its natural bin in one bank, and nothing else is written
  a_write_one_bank :
  assert property (@(posedge clk) !rst_n || bank_write == (in_write ? (NUM_BANKS'(1) << window_bank) : '0));

  a_write_address :
  assert property (@(posedge clk) !rst_n || !in_write || bank_address[window_bank] == natural_bin(
      in_position
  ));

  a_banks_alternate :
  assert property (@(posedge clk) !rst_n || !in_first || first_window_q || write_bank != window_bank_q);

  // Read in bin order from the bank just written, and from no other
  a_read_port :
  assert property (@(posedge clk) !rst_n || (read_active_q ?
      (bank_read[read_bank_q] && !bank_read[!read_bank_q] &&
       bank_address[read_bank_q] == read_position_q) : (bank_read == '0)));

  // Exclusive ownership: a bank being read out is never written
  a_no_overwrite :
  assert property (@(posedge clk) !rst_n || !read_active_q || !bank_write[read_bank_q]);

  // Output framing two cycles after the last sample
  logic             out_expected_q;
  logic [BIN_W-1:0] out_bin_expected_q;
  logic             out_bank_expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_expected_q      <= 1'b0;
      out_bin_expected_q  <= '0;
      out_bank_expected_q <= 1'b0;
    end else begin
      out_expected_q      <= read_active_q;
      out_bin_expected_q  <= read_position_q;
      out_bank_expected_q <= read_bank_q;
    end
  end

  a_out_valid :
  assert property (@(posedge clk) !rst_n || out_valid == out_expected_q);

  a_out_bin :
  assert property (@(posedge clk) !rst_n || !out_valid ||
      (out_bin == out_bin_expected_q && out_first == (out_bin_expected_q == '0) &&
       out_last == (out_bin_expected_q == LAST_BIN)));

  a_out_flags :
  assert property (@(posedge clk) !rst_n || out_valid || (!out_first && !out_last));

  a_out_bank :
  assert property (@(posedge clk) !rst_n || !out_valid || u_dut.read_bank_q1 == out_bank_expected_q);

endmodule

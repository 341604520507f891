// Channel estimator, pilot tracker and equalizer of the symbol path
//
// Every FFT window first goes through the least-squares pass, which leaves
// the channel estimate (section B) or the received carriers (data symbols) in
// one bank of a two-bank window buffer. A second pass per window then either
// stores the inverse estimate and reliability of each carrier, or tracks the
// pilots and equalizes the symbol into a record. Second passes take 200 cycles
// and run one at a time in window order, so they keep up with back-to-back
// windows of 256 cycles.
module fmg_chan_est
  import fmg_pkg::*;
  import fmg_chan_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 32
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_SLOTS-1:0][EPOCH_W-1:0] sched_all_epoch,

    input logic                 fft_chan_valid,
    input logic                 fft_chan_first,
    input logic                 fft_chan_last,
    input logic     [BIN_W-1:0] fft_chan_bin,
    input fft_tag_t             fft_chan_tag,
    input cplx18_t              fft_chan_value,

    output logic                chan_ref_read,
    output logic    [BIN_W-1:0] chan_ref_address,
    input  cplx16_t             ref_chan_data,

    output logic  chan_win_slip_valid,
    output slip_t chan_win_slip,

    output logic         chan_out_valid,
    output record_beat_t chan_out_beat,

    output logic       chan_regs_busy,
    output count_bus_t chan_regs_count
);

  localparam int unsigned STORE_DEPTH = NUM_STREAMS * NUM_USED;
  localparam int unsigned STORE_ADDRESS_W = $clog2(STORE_DEPTH);
  localparam int unsigned PILOT_DEPTH = NUM_STREAMS * NUM_PILOTS;
  localparam int unsigned PILOT_ADDRESS_W = $clog2(PILOT_DEPTH);
  localparam int unsigned BANK_DEPTH = 2 * FFT_N;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned STREAM_INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;

  typedef struct packed {
    window_info_t             info;
    logic                     ready;
    logic signed [TURN_W-1:0] phase;
    logic signed [TURN_W-1:0] step;
    logic signed [7:0]        frac;
  } pending_t;

  // LS pass
  logic                                 ls_bank_write;
  logic           [ BANK_ADDRESS_W-1:0] ls_bank_address;
  cplx_h_t                              ls_bank_data;
  cplx18_t                              ls_pilot_value    [ NUM_PILOTS];
  logic                                 ls_done;
  window_info_t                         ls_done_info;
  logic                                 ls_stale;
  logic           [       STREAM_W-1:0] ls_stale_stream;
  logic                                 ls_busy;

  // Window buffer
  logic                                 bank_read;
  logic           [ BANK_ADDRESS_W-1:0] bank_read_address;
  cplx_h_t                              bank_read_data;

  // Carrier and pilot stores
  logic                                 inv_store_write;
  logic           [STORE_ADDRESS_W-1:0] inv_store_address;
  carrier_entry_t                       inv_store_data;
  logic                                 inv_pilot_write;
  logic           [PILOT_ADDRESS_W-1:0] inv_pilot_address;
  inverse_t                             inv_pilot_data;
  logic                                 eq_store_read;
  logic           [STORE_ADDRESS_W-1:0] eq_store_address;
  carrier_entry_t                       store_eq_data;
  logic                                 pilot_read;
  logic           [PILOT_ADDRESS_W-1:0] pilot_address;
  inverse_t                             pilot_data;

  // Second passes
  logic                                 inv_start;
  logic                                 inv_bank_read;
  logic           [ BANK_ADDRESS_W-1:0] inv_bank_address;
  logic                                 inv_done;
  logic                                 inv_busy;
  logic                                 eq_start;
  logic                                 eq_bank_read;
  logic           [ BANK_ADDRESS_W-1:0] eq_bank_address;
  logic                                 eq_done;
  logic                                 eq_busy;
  symbol_tag_t                          eq_tag;
  lend_t                                inv_eq_lend;
  lent_products_t                       eq_inv_products;

  // Pilot tracking
  logic                                 pilot_start;
  logic                                 pilot_clear;
  logic                                 pilot_done;
  logic signed    [         TURN_W-1:0] pilot_phase;
  logic signed    [                7:0] pilot_frac;
  logic signed    [         TURN_W-1:0] pilot_step;
  logic                                 pilot_slip;
  logic                                 pilot_later;
  logic                                 pilot_busy;

  // Window queue
  pending_t                             pending_q         [QUEUE_DEPTH];
  logic           [    QUEUE_DEPTH-1:0] pending_valid_q;
  logic                                 head_q;
  logic                                 tail_q;
  logic                                 tracked_q;
  logic                                 second_busy_q;
  pending_t                             head;
  logic                                 head_start;

  fmg_chan_ls u_ls (
      .clk             (clk),
      .rst_n           (rst_n),
      .sched_all_epoch (sched_all_epoch),
      .fft_chan_valid  (fft_chan_valid),
      .fft_chan_first  (fft_chan_first),
      .fft_chan_last   (fft_chan_last),
      .fft_chan_bin    (fft_chan_bin),
      .fft_chan_tag    (fft_chan_tag),
      .fft_chan_value  (fft_chan_value),
      .chan_ref_read   (chan_ref_read),
      .chan_ref_address(chan_ref_address),
      .ref_chan_data   (ref_chan_data),
      .ls_bank_write   (ls_bank_write),
      .ls_bank_address (ls_bank_address),
      .ls_bank_data    (ls_bank_data),
      .ls_pilot_value  (ls_pilot_value),
      .ls_done         (ls_done),
      .ls_done_info    (ls_done_info),
      .ls_stale        (ls_stale),
      .ls_stale_stream (ls_stale_stream),
      .ls_busy         (ls_busy)
  );

  // Window buffer, two banks of 256 bins. The second pass of a window reads
  // its bank while the next window fills the other one.
  assign bank_read         = inv_bank_read || eq_bank_read;
  assign bank_read_address = inv_bank_read ? inv_bank_address : eq_bank_address;

  fmg_ram_1r1w #(
      .WIDTH($bits(cplx_h_t)),
      .DEPTH(BANK_DEPTH)
  ) u_bank_ram (
      .clk          (clk),
      .read_enable  (bank_read),
      .read_address (bank_read_address),
      .read_data    (bank_read_data),
      .write_enable (ls_bank_write),
      .write_address(ls_bank_address),
      .write_data   (ls_bank_data)
  );

  fmg_ram_1r1w #(
      .WIDTH($bits(carrier_entry_t)),
      .DEPTH(STORE_DEPTH)
  ) u_store_ram (
      .clk          (clk),
      .read_enable  (eq_store_read),
      .read_address (eq_store_address),
      .read_data    (store_eq_data),
      .write_enable (inv_store_write),
      .write_address(inv_store_address),
      .write_data   (inv_store_data)
  );

  fmg_ram_1r1w #(
      .WIDTH($bits(inverse_t)),
      .DEPTH(PILOT_DEPTH)
  ) u_pilot_ram (
      .clk          (clk),
      .read_enable  (pilot_read),
      .read_address (pilot_address),
      .read_data    (pilot_data),
      .write_enable (inv_pilot_write),
      .write_address(inv_pilot_address),
      .write_data   (inv_pilot_data)
  );

  // Pilot tracking starts as soon as a symbol window is in its bank
  assign pilot_start = ls_done && (ls_done_info.tag.kind == WIN_SYMBOL);
  assign pilot_clear = ls_done && (ls_done_info.tag.kind == WIN_PREAMBLE);

  fmg_chan_pilot #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_pilot (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (pilot_clear),
      .clear_stream (STREAM_INDEX_W'(ls_done_info.tag.stream)),
      .start        (pilot_start),
      .start_stream (STREAM_INDEX_W'(ls_done_info.tag.stream)),
      .start_pilots (ls_pilot_value),
      .pilot_read   (pilot_read),
      .pilot_address(pilot_address),
      .pilot_data   (pilot_data),
      .done         (pilot_done),
      .done_phase   (pilot_phase),
      .done_frac    (pilot_frac),
      .done_step    (pilot_step),
      .done_slip    (pilot_slip),
      .done_later   (pilot_later),
      .busy         (pilot_busy)
  );

  // Windows wait here for their second pass. Preamble windows are ready at
  // once, symbol windows when their pilots are done. The tracker always
  // finishes the youngest entry, because windows are 256 cycles apart.
  assign head       = pending_q[head_q];
  assign head_start = pending_valid_q[head_q] && head.ready && !second_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= '0;
      head_q          <= 1'b0;
      tail_q          <= 1'b0;
      tracked_q       <= 1'b0;
      second_busy_q   <= 1'b0;
    end else begin
      if (ls_done) begin
        pending_valid_q[tail_q] <= 1'b1;
        tail_q                  <= !tail_q;
        tracked_q               <= tail_q;
      end
      if (head_start) begin
        pending_valid_q[head_q] <= 1'b0;
        head_q                  <= !head_q;
      end
      if (head_start) begin
        second_busy_q <= 1'b1;
      end else if (inv_done || eq_done) begin
        second_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ls_done) begin
      pending_q[tail_q].info  <= ls_done_info;
      pending_q[tail_q].ready <= ls_done_info.tag.kind == WIN_PREAMBLE;
    end
    if (pilot_done) begin
      pending_q[tracked_q].ready <= 1'b1;
      pending_q[tracked_q].phase <= pilot_phase;
      pending_q[tracked_q].step  <= pilot_step;
      pending_q[tracked_q].frac  <= pilot_frac;
    end
  end

  assign inv_start = head_start && (head.info.tag.kind == WIN_PREAMBLE);
  assign eq_start  = head_start && (head.info.tag.kind != WIN_PREAMBLE);

  fmg_chan_inverse #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_inverse (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (inv_start),
      .start_info       (head.info),
      .inv_bank_read    (inv_bank_read),
      .inv_bank_address (inv_bank_address),
      .bank_inv_data    (bank_read_data),
      .inv_store_write  (inv_store_write),
      .inv_store_address(inv_store_address),
      .inv_store_data   (inv_store_data),
      .inv_pilot_write  (inv_pilot_write),
      .inv_pilot_address(inv_pilot_address),
      .inv_pilot_data   (inv_pilot_data),
      .inv_eq_lend      (inv_eq_lend),
      .eq_inv_products  (eq_inv_products),
      .inv_done         (inv_done),
      .inv_busy         (inv_busy)
  );

  assign eq_tag = '{
          stream: head.info.tag.stream,
          epoch: head.info.tag.epoch,
          symbol: head.info.tag.symbol,
          start_time: head.info.tag.start_time,
          cfo: head.info.tag.cfo,
          frame_count: head.info.tag.frame_count
      };

  fmg_equalizer #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_equalizer (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (eq_start),
      .start_tag       (eq_tag),
      .start_bank      (head.info.bank),
      .start_phase     (head.phase),
      .start_step      (head.step),
      .start_frac      (head.frac),
      .eq_bank_read    (eq_bank_read),
      .eq_bank_address (eq_bank_address),
      .bank_eq_data    (bank_read_data),
      .eq_store_read   (eq_store_read),
      .eq_store_address(eq_store_address),
      .store_eq_data   (store_eq_data),
      .chan_out_valid  (chan_out_valid),
      .chan_out_beat   (chan_out_beat),
      .inv_eq_lend     (inv_eq_lend),
      .eq_inv_products (eq_inv_products),
      .eq_done         (eq_done),
      .eq_busy         (eq_busy)
  );

  // Symbol slip, posted with the window's own epoch and frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_win_slip_valid <= 1'b0;
      chan_win_slip       <= '0;
    end else begin
      chan_win_slip_valid <= pilot_done && pilot_slip;
      if (pilot_done) begin
        chan_win_slip <= '{
            stream: pending_q[tracked_q].info.tag.stream,
            epoch: pending_q[tracked_q].info.tag.epoch,
            frame: pending_q[tracked_q].info.tag.frame_count[FRAME_TAG_W-1:0],
            symbol: pending_q[tracked_q].info.tag.symbol,
            later: pilot_later
        };
      end
    end
  end

  // Counters
  always_comb begin
    chan_regs_count = '0;
    chan_regs_count[CNT_STALE] = '{valid: ls_stale, stream: ls_stale_stream};
  end

  assign chan_regs_busy = ls_busy || (pending_valid_q != '0) || pilot_busy || second_busy_q
      || inv_busy || eq_busy;

endmodule

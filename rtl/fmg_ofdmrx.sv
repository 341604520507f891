// Flamingo-OFDMRX top level
//
// Samples enter the ingress FIFOs, and the slot scheduler runs every stream
// through the history and the dual-lag correlator in its own slot of a
// 32-cycle round. Frame decisions come from the fine-timing engine, which
// works on history snapshots; the window reader then feeds the shared FFT,
// the channel estimator and equalizer, and the output buffer.
module fmg_ofdmrx
  import fmg_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 32,
    parameter int unsigned SAMPLE_W = 16,
    parameter int unsigned APB_ADDR_W = 16
) (
    input logic clk,
    input logic rst_n,

    // Sample input
    input logic                 s_axis_tvalid,
    input logic [         31:0] s_axis_tdata,
    input logic [STREAM_W-1:0]  s_axis_tid,
    input logic [  TIME_W-1:0]  s_axis_tuser,

    // Record output
    output logic                  m_axis_tvalid,
    input  logic                  m_axis_tready,
    output logic [OUT_DATA_W-1:0] m_axis_tdata,
    output logic [  STREAM_W-1:0] m_axis_tid,
    output record_e               m_axis_tuser,
    output logic                  m_axis_tlast,

    // Configuration
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic irq
);

  // Reset release
  logic rst_sync_n;

  fmg_sync_reset u_sync_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Register outputs
  stream_cfg_t                              regs_all_cfg          [NUM_SLOTS];
  logic        [NUM_SLOTS-1:0]              regs_all_enable;
  logic        [NUM_SLOTS-1:0]              regs_sched_restart;
  logic                                     regs_win_build;
  logic                                     regs_ref_write;
  logic        [BIN_W-1:0]                  regs_ref_address;
  cplx16_t                                  regs_ref_data;

  // Shared stream state
  logic        [ CYCLE_W-1:0]               sched_all_cycle;
  logic        [NUM_SLOTS-1:0][EPOCH_W-1:0] sched_all_epoch;
  write_event_t                             sched_all_written;

  // Ingress and slot pipeline
  logic                                     sched_ingress_pop;
  logic        [STREAM_W-1:0]               sched_ingress_stream;
  logic                                     ingress_sched_valid;
  in_sample_t                               ingress_sched_sample;
  logic        [NUM_SLOTS-1:0]              ingress_regs_empty;
  logic                                     ingress_regs_bad_tid;

  // History ports
  hist_addr_t                               sched_hist_read_a;
  hist_addr_t                               sched_hist_read_b;
  hist_addr_t                               sched_hist_write;
  hist_column_t                             sched_hist_write_column;
  logic        [  TIME_W-1:0]               sched_hist_write_time;
  hist_column_t                             hist_sched_column_a;
  hist_column_t                             hist_sched_column_b;
  hist_req_t                                win_hist_req;
  logic                                     hist_win_grant;
  logic                                     hist_win_valid;
  hist_rsp_t                                hist_win_rsp;
  hist_req_t                                ft_hist_req;
  logic                                     hist_ft_grant;
  logic                                     hist_ft_valid;
  hist_rsp_t                                hist_ft_rsp;

  // Correlator and frequency offset
  logic                                     sched_corr_valid;
  corr_in_t                                 sched_corr_in;
  logic                                     corr_sched_valid;
  corr_out_t                                corr_sched_out;
  logic                                     sched_cfo_valid;
  cfo_request_t                             sched_cfo_request;
  logic                                     cfo_ft_valid;
  ft_job_t                                  cfo_ft_job;

  // Decisions and headers
  logic                                     ft_all_decision_valid;
  decision_t                                ft_all_decision;
  logic                                     ft_out_header_valid;
  header_entry_t                            ft_out_header;
  frame_sent_t                              out_win_header_sent;
  window_done_t                             win_sched_done;

  // FFT and symbol path
  logic                                     win_fft_valid;
  logic                                     win_fft_first;
  logic                                     win_fft_inverse;
  fft_tag_t                                 win_fft_tag;
  cplx16_t                                  win_fft_sample;
  logic                                     fft_all_valid;
  logic                                     fft_all_first;
  logic                                     fft_all_last;
  logic        [   BIN_W-1:0]               fft_all_bin;
  fft_tag_t                                 fft_all_tag;
  cplx18_t                                  fft_all_value;
  logic                                     win_ref_read;
  logic        [   BIN_W-1:0]               win_ref_address;
  logic                                     chan_ref_read;
  logic        [   BIN_W-1:0]               chan_ref_address;
  cplx16_t                                  ref_all_data;
  slip_t                                    chan_win_slip;
  logic                                     chan_win_slip_valid;
  logic                                     chan_out_valid;
  record_beat_t                             chan_out_beat;

  // Counters and busy flags
  count_bus_t                               ingress_regs_count;
  count_bus_t                               sched_regs_count;
  count_bus_t                               ft_regs_count;
  count_bus_t                               win_regs_count;
  count_bus_t                               chan_regs_count;
  count_bus_t                               out_regs_count;
  logic                                     ft_regs_busy;
  logic                                     win_regs_busy;
  logic                                     chan_regs_busy;
  logic                                     out_regs_busy;
  logic                                     sched_regs_busy;
  logic                                     ft_regs_ref_ready;
  stream_state_e                            sched_regs_state      [NUM_SLOTS];

  fmg_regs #(
      .NUM_STREAMS(NUM_STREAMS),
      .SAMPLE_W   (SAMPLE_W),
      .APB_ADDR_W (APB_ADDR_W)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .paddr               (paddr),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .irq                 (irq),
      .regs_all_cfg        (regs_all_cfg),
      .regs_all_enable     (regs_all_enable),
      .regs_sched_restart  (regs_sched_restart),
      .regs_win_build      (regs_win_build),
      .regs_ref_write      (regs_ref_write),
      .regs_ref_address    (regs_ref_address),
      .regs_ref_data       (regs_ref_data),
      .ref_regs_data       (ref_all_data),
      .sched_regs_state    (sched_regs_state),
      .sched_all_epoch     (sched_all_epoch),
      .ingress_regs_empty  (ingress_regs_empty),
      .ingress_regs_bad_tid(ingress_regs_bad_tid),
      .ingress_regs_count  (ingress_regs_count),
      .sched_regs_count    (sched_regs_count),
      .ft_regs_count       (ft_regs_count),
      .win_regs_count      (win_regs_count),
      .chan_regs_count     (chan_regs_count),
      .out_regs_count      (out_regs_count),
      .sched_regs_busy     (sched_regs_busy),
      .ft_regs_busy        (ft_regs_busy),
      .win_regs_busy       (win_regs_busy),
      .chan_regs_busy      (chan_regs_busy),
      .out_regs_busy       (out_regs_busy),
      .ft_regs_ref_ready   (ft_regs_ref_ready)
  );

  fmg_ref_ram u_ref_ram (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .regs_ref_write  (regs_ref_write),
      .regs_ref_address(regs_ref_address),
      .regs_ref_data   (regs_ref_data),
      .win_ref_read    (win_ref_read),
      .win_ref_address (win_ref_address),
      .chan_ref_read   (chan_ref_read),
      .chan_ref_address(chan_ref_address),
      .ref_all_data    (ref_all_data)
  );

  fmg_ingress #(
      .NUM_STREAMS(NUM_STREAMS),
      .SAMPLE_W   (SAMPLE_W)
  ) u_ingress (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .s_axis_tvalid       (s_axis_tvalid),
      .s_axis_tdata        (s_axis_tdata),
      .s_axis_tid          (s_axis_tid),
      .s_axis_tuser        (s_axis_tuser),
      .sched_all_cycle     (sched_all_cycle),
      .regs_all_enable     (regs_all_enable),
      .sched_ingress_pop   (sched_ingress_pop),
      .sched_ingress_stream(sched_ingress_stream),
      .ingress_sched_valid (ingress_sched_valid),
      .ingress_sched_sample(ingress_sched_sample),
      .ingress_regs_empty  (ingress_regs_empty),
      .ingress_regs_bad_tid(ingress_regs_bad_tid),
      .ingress_regs_count  (ingress_regs_count)
  );

  fmg_stream_sched #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_stream_sched (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .regs_all_cfg           (regs_all_cfg),
      .regs_all_enable        (regs_all_enable),
      .regs_sched_restart     (regs_sched_restart),
      .sched_all_cycle        (sched_all_cycle),
      .sched_all_epoch        (sched_all_epoch),
      .sched_all_written      (sched_all_written),
      .sched_ingress_pop      (sched_ingress_pop),
      .sched_ingress_stream   (sched_ingress_stream),
      .ingress_sched_valid    (ingress_sched_valid),
      .ingress_sched_sample   (ingress_sched_sample),
      .sched_hist_read_a      (sched_hist_read_a),
      .sched_hist_read_b      (sched_hist_read_b),
      .sched_hist_write       (sched_hist_write),
      .sched_hist_write_column(sched_hist_write_column),
      .sched_hist_write_time  (sched_hist_write_time),
      .hist_sched_column_a    (hist_sched_column_a),
      .hist_sched_column_b    (hist_sched_column_b),
      .sched_corr_valid       (sched_corr_valid),
      .sched_corr_in          (sched_corr_in),
      .corr_sched_valid       (corr_sched_valid),
      .corr_sched_out         (corr_sched_out),
      .sched_cfo_valid        (sched_cfo_valid),
      .sched_cfo_request      (sched_cfo_request),
      .ft_sched_decision_valid(ft_all_decision_valid),
      .ft_sched_decision      (ft_all_decision),
      .win_sched_done         (win_sched_done),
      .sched_regs_state       (sched_regs_state),
      .sched_regs_busy        (sched_regs_busy),
      .sched_regs_count       (sched_regs_count)
  );

  fmg_history #(
      .NUM_STREAMS(NUM_STREAMS),
      .SAMPLE_W   (SAMPLE_W)
  ) u_history (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .sched_hist_read_a      (sched_hist_read_a),
      .sched_hist_read_b      (sched_hist_read_b),
      .sched_hist_write       (sched_hist_write),
      .sched_hist_write_column(sched_hist_write_column),
      .sched_hist_write_time  (sched_hist_write_time),
      .hist_sched_column_a    (hist_sched_column_a),
      .hist_sched_column_b    (hist_sched_column_b),
      .win_hist_req           (win_hist_req),
      .hist_win_grant         (hist_win_grant),
      .hist_win_valid         (hist_win_valid),
      .hist_win_rsp           (hist_win_rsp),
      .ft_hist_req            (ft_hist_req),
      .hist_ft_grant          (hist_ft_grant),
      .hist_ft_valid          (hist_ft_valid),
      .hist_ft_rsp            (hist_ft_rsp)
  );

  fmg_correlator #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_correlator (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .sched_corr_valid(sched_corr_valid),
      .sched_corr_in   (sched_corr_in),
      .corr_sched_valid(corr_sched_valid),
      .corr_sched_out  (corr_sched_out)
  );

  fmg_cfo u_cfo (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .sched_cfo_valid  (sched_cfo_valid),
      .sched_cfo_request(sched_cfo_request),
      .cfo_ft_valid     (cfo_ft_valid),
      .cfo_ft_job       (cfo_ft_job)
  );

  fmg_fine_timing #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_fine_timing (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .sched_all_cycle      (sched_all_cycle),
      .sched_all_epoch      (sched_all_epoch),
      .cfo_ft_valid         (cfo_ft_valid),
      .cfo_ft_job           (cfo_ft_job),
      .ft_hist_req          (ft_hist_req),
      .hist_ft_grant        (hist_ft_grant),
      .hist_ft_valid        (hist_ft_valid),
      .hist_ft_rsp          (hist_ft_rsp),
      .fft_ft_valid         (fft_all_valid),
      .fft_ft_first         (fft_all_first),
      .fft_ft_bin           (fft_all_bin),
      .fft_ft_tag           (fft_all_tag),
      .fft_ft_value         (fft_all_value),
      .ft_all_decision_valid(ft_all_decision_valid),
      .ft_all_decision      (ft_all_decision),
      .ft_out_header_valid  (ft_out_header_valid),
      .ft_out_header        (ft_out_header),
      .ft_regs_ref_ready    (ft_regs_ref_ready),
      .ft_regs_busy         (ft_regs_busy),
      .ft_regs_count        (ft_regs_count)
  );

  fmg_win_reader #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_win_reader (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .sched_all_epoch        (sched_all_epoch),
      .sched_all_written      (sched_all_written),
      .ft_win_decision_valid  (ft_all_decision_valid),
      .ft_win_decision        (ft_all_decision),
      .out_win_header_sent    (out_win_header_sent),
      .chan_win_slip_valid    (chan_win_slip_valid),
      .chan_win_slip          (chan_win_slip),
      .regs_win_build         (regs_win_build),
      .win_ref_read           (win_ref_read),
      .win_ref_address        (win_ref_address),
      .ref_win_data           (ref_all_data),
      .win_hist_req           (win_hist_req),
      .hist_win_grant         (hist_win_grant),
      .hist_win_valid         (hist_win_valid),
      .hist_win_rsp           (hist_win_rsp),
      .win_fft_valid          (win_fft_valid),
      .win_fft_first          (win_fft_first),
      .win_fft_inverse        (win_fft_inverse),
      .win_fft_tag            (win_fft_tag),
      .win_fft_sample         (win_fft_sample),
      .win_sched_done         (win_sched_done),
      .win_regs_busy          (win_regs_busy),
      .win_regs_count         (win_regs_count)
  );

  fmg_fft u_fft (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .in_valid   (win_fft_valid),
      .in_first   (win_fft_first),
      .in_inverse (win_fft_inverse),
      .in_tag     (win_fft_tag),
      .in_sample  (win_fft_sample),
      .out_valid  (fft_all_valid),
      .out_first  (fft_all_first),
      .out_last   (fft_all_last),
      .out_bin    (fft_all_bin),
      .out_tag    (fft_all_tag),
      .out_value  (fft_all_value)
  );

  fmg_chan_est #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_chan_est (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .sched_all_epoch    (sched_all_epoch),
      .fft_chan_valid     (fft_all_valid),
      .fft_chan_first     (fft_all_first),
      .fft_chan_last      (fft_all_last),
      .fft_chan_bin       (fft_all_bin),
      .fft_chan_tag       (fft_all_tag),
      .fft_chan_value     (fft_all_value),
      .chan_ref_read      (chan_ref_read),
      .chan_ref_address   (chan_ref_address),
      .ref_chan_data      (ref_all_data),
      .chan_win_slip_valid(chan_win_slip_valid),
      .chan_win_slip      (chan_win_slip),
      .chan_out_valid     (chan_out_valid),
      .chan_out_beat      (chan_out_beat),
      .chan_regs_busy     (chan_regs_busy),
      .chan_regs_count    (chan_regs_count)
  );

  fmg_out_buf #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_out_buf (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .sched_all_cycle    (sched_all_cycle),
      .sched_all_epoch    (sched_all_epoch),
      .ft_out_header_valid(ft_out_header_valid),
      .ft_out_header      (ft_out_header),
      .chan_out_valid     (chan_out_valid),
      .chan_out_beat      (chan_out_beat),
      .out_win_header_sent(out_win_header_sent),
      .m_axis_tvalid      (m_axis_tvalid),
      .m_axis_tready      (m_axis_tready),
      .m_axis_tdata       (m_axis_tdata),
      .m_axis_tid         (m_axis_tid),
      .m_axis_tuser       (m_axis_tuser),
      .m_axis_tlast       (m_axis_tlast),
      .out_regs_busy      (out_regs_busy),
      .out_regs_count     (out_regs_count)
  );

endmodule
